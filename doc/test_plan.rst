Loughor-DSP test plan
=====================

The core is verified against one reference model, an instruction-set model
in SystemVerilog (``dv/model/ldsp_iss.sv``) written from the instruction set
and interface specifications. A checker bound to the commit stage
(``dv/bind/ldsp_commit_chk.sv``) compares every bundle that leaves C (PC,
successor, register, accumulator and store writes, trap, cause and error log)
with the model. Test programs are built by assembler functions in the
testbench (``dv/tb/ldsp_asm.svh``), so no toolchain is needed. Bus-functional
models drive AXI, APB, the interrupt lines and the halt and run lines, and
upset tasks (``dv/tb/ldsp_upset.svh``) flip bits in flops and in the SRAM
model arrays. Expected kernel outputs come from NumPy, never from the design.

Every test runs on fixed seeds, with assertions on and from a random initial
state of the flops and SRAM models. A test that cannot run counts as failed.
Top-level tests are listed in ``dv/tests/ldsp_tests.list`` and unit
testbenches live in ``dv/unit/<unit>/``.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Exists now
   * - Reference model, commit checker, assembler, BFMs, upset tasks
     - written
   * - Top-level directed tests
     - written for the scalar slot, loops, exceptions, interrupts, halt and
       run, reset, memory, the vector slots, ECC and DMA (below)
   * - Random programs
     - written, five flavours on fixed seeds
   * - Unit testbenches
     - fetch, lsu, vmac, secded, axi, dma, apb, scrub, common, tmr, ctrl
       and the model self-test (iss)
   * - Kernel tests against NumPy
     - written for the FIR, dot products and the radix-4 FFT
   * - Target measurements
     - FIR MAC-slot use, DMA wait and throughput, branch penalty, issue
       rate and the cost of a correctable error on each kind of read
   * - Upset campaign
     - 10,000 runs by ``make campaign`` outside CI, and 100 fixed seeds and
       six named cases in ``make test``
   * - Murphi models
     - ``model/ldsp_bankword.m`` and ``model/ldsp_pipeline.m``, run by
       ``make model`` outside CI
   * - Coverage
     - line, branch and cover-point coverage by ``make coverage``
   * - Proofs
     - both bank arbiters, commit atomicity and replay progress by ``make
       formal``

Top-level directed tests
------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Covers
   * - ``scalar_alu``, ``scalar_branch``
     - every SB operation with edge values, branches taken and not taken,
       jumps, calls and links
   * - ``scalar_hazard``
     - producer and consumer pairs of the stall table, R consumers included
   * - ``scalar_bundles``
     - bundle lengths 1 to 4 at every line offset
   * - ``scalar_branch_penalty``
     - the two-cycle taken-branch cost at every offset
   * - ``scalar_loops``, ``scalar_loop_exit``
     - loops of one to four bundles over one to three lines, counts 1 to 3,
       a branch or loop setup at each body position, and a branch from the
       body to the bundle after the loop end in the same line
   * - ``scalar_illegal``, ``scalar_exceptions``
     - every legality rule and every exception cause
   * - ``scalar_fatal``, ``scalar_irq``, ``scalar_halt_run``
     - fatal halt, interrupt lines and priority, halt and run from APB and
       pins
   * - ``scalar_ecc_srf``, ``scalar_ecc_fetch``, ``scalar_parity``
     - upsets in the scalar file, in fetched words and in every parity-covered
       pipeline register. Uncorrectable words trap and correctable ones
       replay, with the log, trap record, error counters and REPLAYS
       checked
   * - ``inject_parity``
     - an injection through APB into every parity-covered pipeline register
       while a program runs, each firing once and refetching with PIPE logged
   * - ``scrub_walk``
     - both scrubber walks over clean TCMs, pass counts, and a correctable
       and an uncorrectable program word found
   * - ``scalar_reset``
     - reset in mid-run and an access in the first cycle after reset
   * - ``scalar_issue_rate``
     - one bundle per cycle for straight-line code of each length
   * - ``scalar_checker``
     - the commit checker reports a program that differs from the model's
       in one immediate (the test passes only if it does)
   * - ``mem_vector_offsets``, ``mem_scalar_sizes``, ``mem_agu``
     - every access size and offset, post-modify modes
   * - ``mem_store_load``, ``mem_store_buffer``
     - loads behind overlapping stores, and odd-halfword vector stores that
       fill the store buffer
   * - ``mem_ecc``
     - correctable and uncorrectable data words under loads, a sub-word
       store and a full-word store (three traps and two replays)
   * - ``vec_valu``, ``vec_readout``, ``vec_complex``
     - the vector ALU, read-out rounding and saturation, complex MACs
   * - ``vec_mac_chain``, ``vec_hazard``
     - MAC chains and read-outs behind MACs, vector dependences
   * - ``vec_ecc``
     - vector register and accumulator upsets
   * - ``kernel_fir``, ``kernel_dot``, ``kernel_fft``
     - the kernels below
   * - ``dma_bursts``, ``dma_decerr``, ``dma_poison``
     - bursts of every type and size with the core halted, decode errors,
       poisoned words
   * - ``dma_traffic``, ``dma_wait``
     - DMA under continuous unaligned vector traffic, the longest wait and
       the throughput
   * - ``dma_reset``
     - reset in mid-burst and AXI access right after reset
   * - ``hold_forward_sweep``
     - a one-cycle E1 hold forced by a DMA beat on the load's bank at every
       cycle offset, with the base or MAC operand forwarded from an ALU result
       or a load at distances 1 to 4
   * - ``hold_mac_chain_sweep``
     - the same hold swept over a MAC chain with vector loads and over a
       MAC then read-out chain
   * - ``ctrl_replay_srf``
     - correctable scalar register reads replay once, the replayed bundle
       commits nine cycles after the replay decision, the registers are rewritten
       clean, and the end bundle of a single-pass inner loop replays with the
       outer loop active
   * - ``ctrl_replay_hold``
     - an interrupt, the halt line and CTRL.HALT arriving during a replay
       wait until the replayed bundle has committed
   * - ``apb_map``
     - reset value, access rule and reserved bits of every APB register,
       PSLVERR with PRDATA 0 on every unmapped word offset, PSLVERR and no
       effect on writes to read-only registers, write-only registers read 0
   * - ``apb_first_cycle``
     - APB accesses during reset and in the first cycle after it (ID, BOOT,
       CTRL.RUN, INJ_INDEX, SCRUB_CTRL), also after a reset in mid-run
   * - ``apb_reset_reads``
     - reads of ID, STATUS, BOOT and an unmapped offset whose setup phase
       falls in the cycle in which ``rst_n`` falls or in the next one return
       the registers as reset leaves them
   * - ``apb_release_writes``
     - writes of INJ_ARM and CTRL.RUN with the setup phase in reset and in
       each of the three cycles after the release fire exactly one injection
       and start exactly one run, checked against the model
   * - ``apb_reset_scrub``, ``apb_reset_inject``
     - reset at every cycle of the scrubber's read and fix of a correctable
       word, and reset while an injection is armed or its read-modify-write
       is in progress. The word keeps its old or its new code, and every
       scrubber and injection register reads 0 after reset
   * - ``reset_tcm_write``
     - ``rst_n`` falling from three cycles before to one cycle after the write
       of a full DMA write, a partial DMA write, a store drain and a scrubber
       fix. The word holds its old or its new value whole with valid check
       bits (the new one when the write comes at or before the core reset),
       every other data TCM word is unchanged, and an AXI and an APB read
       started in the first cycle after the release end at the fourth edge
   * - ``inject_srf``, ``inject_vrf``, ``inject_acc``, ``inject_dtcm``,
       ``inject_ptcm``
     - APB injection of one and two bits into each array while the FIR, the
       dot products or a random program run, each placed just after the last
       read of the word for a while. The end state, the kernel outputs, the
       error log, the trap record and the counters are compared with the
       model, which is told of each flip when ``ij_done`` fires
   * - ``inject_fbuf``, ``inject_stbuf``, ``inject_pipe``, ``inject_ctrl``
     - the same for the arrays the model does not hold: every fetch-buffer
       word, store-buffer entries under back-to-back unaligned stores (two
       flipped check bits must poison the word), all 21 parity registers,
       and control words, with two bits in LC0 ending in the fatal halt
   * - ``inject_arm``
     - INJ_ARM read back while an injection waits, disarm, a target changed
       while armed, and an index outside each array (fires, changes nothing)
   * - ``scrub_dtcm``, ``scrub_ptcm``
     - correctable words at both ends and inside each TCM are rewritten with
       their clean code, uncorrectable and poisoned words are left as they
       are, logged with UE and set ERRIRQ, and the log, SCRUB_STAT flags,
       DPOS, PPOS and SCRUB_PASS follow each walk, also when stopped and
       resumed, at INTERVAL 3 and with a kernel running
   * - ``scrub_pass_time``
     - the pass time of both walks with and without core and DMA traffic
   * - ``scrub_meet_drain_dma``, ``scrub_meet_repair``, ``scrub_dma_write``
     - the requests that meet on one word (below)
   * - ``dma_wait_scrub``, ``dma_wait_inject``
     - ``dma_wait`` with both walks at INTERVAL 0, and with correctable
       words injected ahead of the core's loads so that it replays
   * - ``weak_ptcm_redirect``
     - a stream of partial DMA writes to one program TCM bank while a loop
       takes a branch every iteration. No redirect waits more than three
       cycles beyond the branch cost
   * - ``ptdma_replay_storm``
     - both AXI channels stream to the program TCM, with partial writes,
       while injections into a loop body keep its fetch replaying and its
       words repaired. Every beat's wait at the port is measured against 16
       cycles, and the log and AXI data are checked
   * - ``ptdma_redirects``
     - back-to-back read and write bursts to the program TCM while a loop
       takes a branch every third bundle, with the port waits, the program
       words and the commit trace checked
   * - ``ptdma_throughput``
     - read and write throughput to each TCM alone under the vector traffic
       of ``dma_wait``, each against 128 MB/s, with the port waits
   * - ``weak_drain_poison``
     - two drains in a row that each find two poisoned edge words log and
       count four events
   * - ``weak_ctrl_two``
     - two control words flipped in one cycle, twice. Each flip counts in
       ERRCNT
   * - ``weak_drain_fix``
     - a byte store and an odd-halfword vector store whose partial words are
       flipped after their check reads, so the drain's merge finds them
       correctable. Both vector-store words come in one cycle. The log, the
       counters and the words are compared with the model
   * - ``weak_dma_merge``
     - partial DMA writes over one correctable word, two correctable words,
       two uncorrectable words and both mixes in one beat. Every word is
       logged and counted, and the log ends as the model predicts
   * - ``weak_ptcm_merge_fix``
     - a partial DMA write over a correctable program word is logged
   * - ``weak_ctrl_three``
     - three control words flipped in one cycle while bundles commit, the
       committed PC the third. All three count in ERRCNT
   * - ``weak_ctrl_clear``
     - four control words flipped in one cycle while bundles commit, two of
       them past the report slots, with an ERRCNT[CTRL] clear ending its
       access phase from two cycles before the flips to two cycles after.
       The count reads 0 after an earlier clear and 4 after a clear in the
       cycle of the flips or later, and ELOG keeps the lowest word with
       OVERFLOW
   * - ``weak_pipe_slot``
     - a PIPE injection into the SB and the LS register of each stage from E1
       to C, armed ahead of six bundles without an operation in that slot.
       It fires once, on the bundle with the operation, which is refetched
       and logged with its PC and slot, and the run ends as the model does
   * - ``weak_acc_kept_lane``
     - upsets of accumulator lanes that CMULR and CMULI keep or replace, each
       followed by a read-out of the lane. A kept lane replays at the complex
       operation, and a replaced one, also with two bits, is overwritten
       without a report, as the model predicts
   * - ``weak_e3_correct``
     - one bit of every word that a vector load over the row wrap, a word
       load and a byte load use is flipped in the E3 register after the E2
       check, and two bits of the vector load's first unused word. Every
       load delivers the stored data with nothing logged
   * - ``cover_irq_lines``
     - every interrupt line taken alone with all eight enabled, then all
       eight raised at once and each dropped once it has been taken, so the
       lowest pending line must win every time
   * - ``cover_index_forward``
     - the index of LW, SW, VLD and VST, the base of an indexed LB and the
       data of an indexed SW, each produced by an ALU operation, MUL, a load,
       a post-modified pointer, VEXT, MFC and VRSUM at distances 1 to 4
   * - ``cover_ptcm_inject``
     - 112 injections into spare program words of both line banks while a
       loop of four-slot bundles (VM NOPs among them) takes a branch in every
       pass and DMA writes partial words and reads elsewhere in the program
       TCM, the last 48 under two 256-beat partial-write bursts
   * - ``cover_ptcm_scrub``
     - the program walk at INTERVAL 0 beside the same loop and DMA traffic,
       with correctable words found by DMA reads and by the walk, all
       rewritten clean and none raising ERRIRQ
   * - ``cover_ptcm_redirect_wait``
     - a taken branch in every pass while partial DMA writes stream into both
       line banks and 300 injections are armed back to back, so that a
       redirect which has waited three cycles is refused again
   * - ``cover_dtcm_aged_beat``
     - byte stores that keep the store buffer full, a load, partial DMA
       writes, DMA reads of 128 correctable words and 200 injections armed
       back to back, all on data TCM bank 5, so that a DMA beat still waits
       after eight cycles. Every word read by DMA ends rewritten clean
   * - ``cover_axi_size``
     - bursts of every type with ``awsize`` and ``arsize`` 4 to 7 into both
       TCMs, which must act as size 3
   * - ``cover_scrub_interval``
     - a data walk at INTERVAL 0xffff, enabled again after a longer pause,
       reads at once and then waits for the interval
   * - ``cover_address_forward``
     - the base of LW and SW and the index of LW and VST, each produced by an
       ALU operation, MUL, a load, a post-modified pointer and VEXT at
       distances 1 to 4, so that every source of the R bus reaches both
       ports
   * - ``cover_errcnt_saturate``
     - the SRF error counter set three events short of 0xFFFFFFFF, then five
       replays. The counter must hold 0xFFFFFFFF in the model and over APB,
       and read 0 after a write
   * - ``cover_dma_write_events``
     - eight partial DMA writes onto poisoned data words in one burst, then
       eight more beside a read burst of correctable words, so that the
       write event FIFO of the AXI port wraps. ERRCNT counts every beat, and
       every written word keeps its poison

Still to write: every control register through MTC and MFC.

Address in R
------------

The base and index of every load and store are consumed in R, and E1
arbitrates from registered address, bank set and overlap. These tests measure
the stall figures of the instruction set from the commit cycles and compare
every run with the model.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Covers
   * - ``e1time_pm_chain``
     - 24 back-to-back post-modify loads and stores on two pointers commit
       one per cycle, and a branch on the pointer right after its update
       does not stall
   * - ``e1time_base_stall``
     - an SB ALU, MUL, VA scalar or load result used as base, as index and
       as store data at d = 1 to 4, each stall checked against
       max(0, A - U - d) with no E1 hold in the run
   * - ``e1time_indexed``
     - an index from MOVI, from a load and from the post-modified pointer of
       the bundle before, and the index of a store at d = 2
   * - ``e1time_circ_chain``, ``e1time_bitrev_chain``
     - circular and bit-reversed post-modify chains commit one per cycle,
       with the circular length written by MTC right before the first access
   * - ``e1time_store_in_e1``
     - word, halfword, byte, vector and nine-bank accesses that overlap the
       store of the bundle just before, so the overlap comes from the entry
       that store takes in the same cycle (24 such issues counted), with a
       vector load stream between the pairs
   * - ``e1time_held_drain``
     - loads held in E1 on an entry that drains during the hold, for a full
       word, a sub-word store merged by read-modify-write and a nine-bank
       straddle. The held load requests no bank, so the drain completes
   * - ``e1time_subword``
     - byte and halfword stores behind overlapping stores at every byte
       offset, and the loads behind them
   * - ``e1time_upset``
     - one flipped bit in the registered overlap vector, address, pointer,
       read flag and bank set of a held access. Each one is refetched, and
       the end state matches the model

Early redirect
--------------
A taken transfer sends its redirect from R before it issues when the bundle
waits there, so these tests put a transfer right behind a bundle that holds
in E1. A monitor in the testbench lists, for every issued transfer, the
cycles from its redirect to its issue (w), and counts squashes, interrupts
and halts that meet a transfer waiting in R. Where the program allows it,
the cost of every transfer is measured at commit and must be max(0, 2 - w)
cycles. Each test also checks that some redirect left before its bundle
issued, and compares the commit trace and the end state with the model.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Covers
   * - ``redirect_hold_bank``
     - BEQ, J, LOOPI and CALL behind a load that a DMA beat on its bank holds,
       swept over 16 start offsets of the beat, DMA reads and writes
   * - ``redirect_hold_overlap``
     - BEQ, BNE, J and CALL behind a load that overlaps the store just before
       it
   * - ``redirect_hold_full``
     - the same transfers behind a store that finds the store buffer full
   * - ``redirect_hold_loop``
     - LOOPI and LOOP setups on both levels behind either hold, and the
       loop-end bundles of the new loops
   * - ``redirect_hold_jr``
     - JR and CALLR to a far target behind either hold, the return by J and
       by JR on the link
   * - ``redirect_chain``
     - J to J to BEQ at three spacings with and without a hold in front, and
       one-bundle self-loops of a post-modify load and of a store that fills
       the buffer
   * - ``redirect_sw_loop``
     - a software loop whose branch shares its bundle with a load whose base
       the bundle before writes. Every iteration of three bundles must take
       five cycles
   * - ``redirect_squash``
     - a trap and a replay (load or sub-word store with a correctable word)
       of an older bundle in the cycle in which a redirect would leave and in
       the cycles in which a sent transfer waits. Both cases are counted and
       must occur for both kinds of squash
   * - ``redirect_irq_halt``
     - an interrupt line and a halt request raised at each of 40 and 24
       cycles of a loop whose transfer waits behind an overlap hold. Some
       interrupt and some halt must be taken while a sent transfer waits
   * - ``redirect_fetch_line``
     - J from every syllable to targets one to eight bundles on, in the
       transfer's own line, the next or the one after, and a backward branch
       within one line, with and without a hold
   * - ``redirect_reset``
     - reset in a cycle in which a sent transfer waits (six runs, reset held
       two to four cycles), then the run requested in the first cycle after
       reset
   * - ``redirect_upset``
     - a flipped target PC and fall-through PC in R, and the flag set in
       error while its branch waits for an operand. Each must refetch and
       end as the model does

``dv/unit/fetch`` repeats its timed branch, nested loop and loop-body transfer
runs with random E1 holds, which stop issue but not the redirect, and checks
that the target issues exactly three cycles after the redirect or one cycle
after the transfer, whichever is later.

Replay and repair
-----------------

The replay tests run each program twice or more from reset: once without
upsets, then once per case with its upsets placed while the core is halted
after the program's setup. The model predicts every replay, trap and log
event, and each case ends with the end state and the error log (ELOG, TREC,
ERRCNT and REPLAYS) compared with the model. The cost of a case is the span
from the first to the last commit after the resume, less the same span of the
run without upsets. Each case prints ``REPLAY_COST <case> <cycles>``, fails
above the specification's 12 cycles, and each test prints its worst case as
``REPLAY_WORST``. Upsets that must land at a given cycle (during a replay, or
after a store's check read) are timed from the commit stamp that the same
bundle had in the run without upsets, because the pipeline runs identically
up to the detection.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Covers
   * - ``replay_fetch``
     - one correctable flip in each syllable of a four-syllable bundle, in a
       check bit, in each line of a line-crossing bundle and in a loop body
   * - ``replay_srf``
     - every scalar read port: SB register and immediate sources, MOVHI,
       both branch operands, JR, the LOOP count, MTC, the load-store base,
       index, store data and post-modify pointer, and the VA scalar sources
   * - ``replay_vrf``, ``replay_acc``
     - every granule on each of the five vector read ports, every lane of an
       accumulator read by a MAC and four lanes read by a read-out
   * - ``replay_load``, ``replay_store``
     - word and vector loads at every start bank, and the check reads of a
       halfword, a byte and both partial words of a straddling vector store
   * - ``replay_dma``
     - DMA reads of a correctable data and program word and of a beat with
       two correctable data words: OKAY with corrected data, the events
       logged with source DMA, and the stored words rewritten clean
   * - ``replay_stbuf``
     - injections into store-buffer data, check bits, address and masks,
       corrected at drain and logged as STBUF
   * - ``replay_ptcm_dma``
     - a fetched-word error under a burst of eight partial DMA writes that
       alternate between the two program TCM line banks, with the burst
       started at each cycle from ten before to three after the detection
   * - ``replay_dtcm_dma``
     - a load error under a FIXED burst of eight partial DMA writes to a word
       in the load's data TCM bank, started at each cycle from ten before to
       three after the detection
   * - ``replay_loop_end``
     - a correctable word read only by the loop-end bundle in its final
       iteration, for a single loop and for nested loops ending on one bundle
   * - ``replay_straddle_ue``
     - the drain of a straddling vector store finding one partial word
       uncorrectable (poison written, ERRIRQ set, the other word written)
   * - ``replay_second_upset``
     - a second flip during the replay: in the same register, data word or
       program word (the replay traps, and a pending interrupt is taken
       after the handler returns), in another array (a second replay), and
       in two more arrays (the third correctable error traps with UE clear)
   * - ``replay_irq``, ``replay_halt``
     - an interrupt or a halt request raised in each of the five cycles from
       the detection. The replayed bundle commits first, and nothing else
       commits before the interrupt or halt is taken
   * - ``replay_addr_reg``
     - a correctable base or index register whose flipped value points at an
       uncorrectable word. The load replays and reads the right word
   * - ``replay_reset``
     - reset at each of the ten cycles from the detection of a scalar, data
       and program word error, with the run requested in the first cycle
       after reset. A word under repair must be either still flipped or
       clean
   * - ``replay_random_s<seed>``
     - random programs of the ``mix`` flavour on fixed seeds, halted
       halfway, with one random correctable flip in the program TCM, scalar
       file, vector file, accumulators or data TCM, twice each

Operands that steer the first pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bundle with a correctable operand must end exactly as the model says,
whatever the uncorrected operand would have done to its first pass. The
``rawread_*`` tests flip one data bit that turns the first pass somewhere
else, and each case runs like the replay cases above: end state with the
whole data TCM, ELOG, TREC, ERRCNT, REPLAYS and cost against the model, no
trap, the replays in the commit trace equal to the model's, and STATUS,
``err_irq_o`` and the PC read back at the halt.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Covers
   * - ``rawread_branch``
     - seven conditional branches whose raw compare operand gives the
       other direction, four taken and three not taken (equality, signed
       and unsigned compares, sign and high bits, either operand), with
       different register and store work on the two paths
   * - ``rawread_jump``
     - JR and CALLR targets whose raw value is other code, the middle of a
       bundle, the JR target, or empty program memory (an illegal bundle)
   * - ``rawread_load``
     - load bases and an index whose raw value faults (above the range,
       misaligned, negative, a vector past the end) or reaches a word with
       two flipped bits that the program never reads
   * - ``rawread_load_dma``
     - word and vector loads whose raw base lies in the DMA area, on the
       words that a stream of FIXED partial DMA writes keeps rewriting from
       before the resume to the halt. At least one write beat must be taken
       per eight running cycles
   * - ``rawread_store``
     - word, halfword and byte store data, and store addresses whose raw
       value is a word the program reads later, misaligned, above the range,
       a partial word with two flipped bits, a post-modify pointer or an
       index
   * - ``rawread_loop``
     - LOOP counts of 4 and 5 that read as 0 and 1, an outer count of 3
       that reads as 1, and a count of 0 that reads as 8
   * - ``rawread_forward``
     - flipped scalar, vector and accumulator words whose reads a forward
       replaces, one or two bundles after the producer (branch, base, both
       slots of one bundle, loop count, MUL result, MOVHI destination, store
       data, JR target, load to VALU, VALU to MAC, read-out to store, MAC
       accumulate and read-out). None may log or replay, and one flipped
       read with no producer in flight must replay


Replay, scrubber and injection items
------------------------------------

Each item of the two features maps to the top-level tests that check it. We
read every test body against its item, and where a test ran but did not show
what the item asks, an ``audit_*`` test was added. A name of the form
``audit_strict_<test>`` runs ``<test>`` and fails in the cycle of its first
commit-checker mismatch. Every other test fails on such a mismatch at its
end or at the start of its next run, when ``clear_trace`` clears the count.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Item
     - Tests
   * - Every syllable of a fetched bundle, a line-crossing bundle, a loop body
     - ``replay_fetch``
   * - Every scalar read port
     - ``replay_srf``, ``ctrl_replay_srf``
   * - Every vector granule on every vector read port
     - ``replay_vrf``
   * - Every accumulator lane
     - ``replay_acc``, ``audit_acc_lanes``
   * - Scalar and vector loads at every start bank
     - ``replay_load``
   * - The check read of a sub-word store
     - ``replay_store``
   * - A DMA read
     - ``replay_dma``
   * - Store-buffer data, address and masks
     - ``replay_stbuf``, ``audit_stbuf_words``
   * - Cost of each case against 12 cycles, worst case in the README
     - ``REPLAY_COST`` and ``REPLAY_WORST`` lines of the tests above
   * - Program TCM worst case, a partial DMA write holding the bank at the
       detection
     - ``replay_ptcm_dma``, ``audit_ptcm_hold``
   * - Last bundle of an inner loop on its final iteration
     - ``replay_loop_end``, ``ctrl_replay_srf``
   * - Straddling sub-word store with one uncorrectable word
     - ``replay_straddle_ue``
   * - Second upset during a replay, same word and another array
     - ``replay_second_upset``
   * - Interrupt during a replay
     - ``replay_irq``, ``ctrl_replay_hold``
   * - Halt request during a replay
     - ``replay_halt``, ``ctrl_replay_hold``
   * - Correctable address register
     - ``replay_addr_reg``, ``review_addr_reg_ce``, ``rawread_load``,
       ``rawread_load_dma``, ``rawread_store``
   * - Reset in mid-replay and mid-repair, run in the first cycle after it
     - ``replay_reset``
   * - Random programs with one correctable upset in every array
     - ``replay_random_s1`` to ``s3`` (five arrays),
       ``audit_random_arrays_s1``, ``audit_random_arrays_s2`` (all nine),
       ``audit_strict_replay_random_s1``
   * - APB injection into every array, one and two bits, under kernels
     - ``inject_srf``, ``inject_vrf``, ``inject_acc``, ``inject_dtcm``,
       ``inject_ptcm``, ``inject_fbuf``, ``inject_stbuf``, ``inject_pipe``,
       ``inject_parity``, ``inject_ctrl``, ``inject_arm``
   * - Scrubber fixes, passes, uncorrectable words left alone, pass time
     - ``scrub_walk``, ``scrub_dtcm``, ``scrub_ptcm``, ``scrub_pass_time``
   * - Scrubber, DMA write and draining store on one word in one cycle
     - ``scrub_meet_drain_dma``, ``audit_meet_three``, ``audit_meet_direct``
   * - Scrubber against a replay repair on one word
     - ``scrub_meet_repair``, ``audit_meet_repair``
   * - DMA write to a program word that the scrubber is repairing
     - ``scrub_dma_write``, ``audit_scrub_dma_overlap``
   * - DMA bound and throughput with the scrubber, and with injections and
       replays
     - ``dma_wait_scrub``, ``dma_wait_inject``
   * - Every APB register, PSLVERR, access in the first cycle after reset
     - ``apb_map``, ``apb_first_cycle``, ``apb_reset_reads``,
       ``apb_release_writes``
   * - Reset in mid-scrub and mid-injection
     - ``apb_reset_scrub``, ``apb_reset_inject``, ``audit_reset_program``
   * - Reset in the cycle of a TCM write
     - ``reset_tcm_write``
   * - Partial DMA writes to one program TCM bank against redirects
     - ``weak_ptcm_redirect``
   * - Two drains in a row, each with two poisoned words
     - ``weak_drain_poison``
   * - Two correctable control-word upsets in one cycle
     - ``weak_ctrl_two``

The added tests:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Covers
   * - ``audit_acc_lanes``
     - a correctable flip in every lane of a0 under a MAC and of a1 under a
       read-out, check bits included, each with its cost
   * - ``audit_stbuf_words``
     - every bit of a store-buffer address and mask word and one bit of every
       data word, each with its cost. The injection moves a cycle at a time
       until the drain logs it, and the log is then compared with the model
   * - ``audit_ptcm_hold``
     - ``replay_ptcm_dma`` with the detections counted that find a program
       TCM line bank held by a read-modify-write, at least one required
   * - ``audit_meet_three``
     - ``scrub_meet_drain_dma`` with the cycles counted in which the
       scrubber, a DMA write and a drain ask for one data TCM bank, at least
       one required
   * - ``audit_meet_direct``
     - a loop of byte stores and a stream of partial DMA writes to other
       bytes of one word, with the data walk reaching the word while both
       run. At least one cycle must hold all three requests, and the word
       ends as the model predicts with a clean code and no event
   * - ``audit_meet_repair``
     - ``scrub_meet_repair`` with the cycles counted in which a replay repair
       meets the scrubber's read or fix on one bank, at least one required
   * - ``audit_scrub_dma_overlap``
     - ``scrub_dma_write`` with the cycles counted in which a DMA beat and a
       repair ask for the program TCM together, at least one required
   * - ``audit_random_arrays_s<seed>``
     - random programs with one single-bit upset in each of the nine arrays,
       three at random places and cycles and up to twelve until one is
       found. Every run is compared with the model, and the checker's
       mismatches of every run count
   * - ``audit_reset_program``
     - reset at every third cycle of the program walk around a correctable
       word, and at each cycle after arming a program TCM injection. The word
       holds its old or new code, the registers read 0, and a run after the
       last reset matches the model

Registered control
------------------

The E1 hold, the squash and the issue decision leave their units from flops,
and a one-bundle buffer sits between D and R. These tests place programs so
that the cycles in which that control acts late meet other events. They see
the core only through its ports, the commit trace and the memory arrays, so
they run unchanged on any pipeline that keeps the instruction set's timing.
Where an event must fall in a given cycle, the program or the upset is
stepped over a range of cycles around it, and the cycles are taken from the
commit stamps of the same run without the event. The buffer between D and R
is full whenever R does not issue, so a bundle that waits for an operand with
another bundle behind it fills it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Covers
   * - ``timing_store_load``
     - a byte, halfword, word and vector store (vector at an even and an odd
       halfword) followed one, two and three bundles later by a load of the
       same bytes, of overlapping bytes and of a word in a bank the store
       does not touch, all 45 compared with the model
   * - ``timing_store_load_full``
     - eight odd-halfword vector stores fill the store buffer, then each
       store size waits in E1 for an entry with the same three loads right
       behind it. Some store must commit more than a cycle after the bundle
       before it
   * - ``timing_dr_squash``
     - a correctable register, data word or program word replays while a
       later bundle waits in R for a load, a read-out or a loaded base, with
       zero to four bundles between them, so the replay decision and the
       squash meet a full buffer. Each case is compared with the model and
       costs at most 12 cycles
   * - ``timing_dr_redirect``
     - every transfer kind right behind a bundle that waits in R, at most two
       cycles per transfer, and BEQ, BNE, JR and LOOP that wait in R for a
       loaded operand with the next bundle behind them
   * - ``timing_dr_irq``
     - an interrupt line raised at every cycle across four bundles that wait
       in R, each taken exactly once
   * - ``timing_dr_loop_end``
     - inner loops whose last bundle, or next to last bundle, waits in R on
       the final pass, alone and nested in an outer loop that ends on the
       same bundle or one bundle later
   * - ``timing_double_read``
     - two bundles in a row that read one correctable scalar register, in
       the ALU, the store data and the VA broadcast ports, without an
       interrupt and with one raised from two cycles before to two cycles
       after the replay decision. Each run has exactly one replay and one
       log event, and the interrupt is taken after the replayed bundle
   * - ``timing_ptcm_hold``
     - a fetched word error while the program walk fixes words of one line
       bank and a FIXED burst of partial DMA writes holds the other, both
       ways round, started at each cycle from ten before to three after the
       detection. Each case prints ``REPLAY_COST`` and fails above 12
       cycles, and some run of each pairing must write both banks within
       three cycles of the detection
   * - ``timing_branch_squash``
     - a correctable register, data word or program word replays while a
       taken BEQ, J or LOOPI, or a BEQ that waits for a loaded operand, is
       zero to five bundles behind it, so the transfer is in R when C
       decides the replay and when the squash acts

APB transfer sequences
----------------------

These tests pin the APB slave down at the ports, so that a change of its
internal timing shows. Transfers run back to back, each setup phase in the
cycle after the previous access phase, unless a test asks for idle cycles
(``back_to_back`` in the APB BFM, off by default). In every test PREADY is
checked in every cycle: 0 while ``rst_n`` is low and until the third edge after
its release, and 1 otherwise. Until the core leaves reset ``halted_o`` must be 1
and ``err_irq_o`` and ``fatal_o`` 0. Expected values come from the register
table of the interface specification and from the model.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Covers
   * - ``apbseq_mix``
     - about 3,000 random transfers with the core halted: writes of every RW and
       clearing register, ELOG_CLR, CTRL with HALT (alone or with RUN), reads
       of every register and of unmapped offsets, and writes to read-only and
       unmapped offsets. Nine in ten transfers follow the previous one with no
       idle cycle, and a write is often read back in the next transfer. Every
       read is checked against the register table, and the program TCM holds
       only HALT bundles, so a core that starts shows in BUNDLES and PC
   * - ``apbseq_write_read``
     - each RW register read, written and read again in consecutive
       transfers, and pairs of writes to two registers before either is read.
       A program with MACs, load-use waits, a replay and a trap runs first,
       then both scrubber walks over corrupted words. A SCRUB_CTRL write clears
       the flags read in the next cycle, and SCRUB_PASS reads 0 right after
       its write. INJ_ARM with NONE reads 1 then 0, and a waiting PIPE
       injection reads 1 until a write of 0
   * - ``apbseq_clear_read``
     - after the same program and walks, the error counters of three arrays
       and the five performance counters are nonzero, and each must read 0 in
       the transfer right after its own write and keep its count until then.
       Each ELOG_CLR bit clears only its own record, seen in the next
       transfer, and ``err_irq_o`` falls at the edge that ends the write. A
       CYCLES read right after its clear while running returns 0 or 1, and
       the next one 2 more
   * - ``apbseq_errors``
     - a write to every read-only register and every unmapped word offset,
       right after a write to an RW register and right before another. Each
       answers PSLVERR, the RW registers keep their own data, the next
       transfer answers without error, and a read-only register keeps its
       value
   * - ``apbseq_unaligned``
     - the same for the three unaligned byte offsets of every register, which
       are not in the register table
   * - ``apbseq_reset``
     - a transfer whose setup phase is driven from three cycles before the
       release of ``rst_n`` to three cycles after it, for every writable
       register, CTRL.HALT, ELOG_CLR, INJ_ARM, an ID read, and writes to STATUS
       and to an unmapped offset. The access phase must end at the fourth edge
       after the release (or at its own second edge when later), the write
       must be read back in the next cycle, and a CTRL.RUN placed the same way
       must start a program that then matches the model
   * - ``apbseq_inject``
     - INJ_ARM reads 1 in the cycle after its write and 0 from the next one
       for scalar register injections, also when the target registers are
       rewritten while a PIPE injection waits, and a PIPE injection disarmed in
       the next transfer never fires. Data and program TCM injections change
       their word by exactly the mask. A program then reads every flipped
       word, and the log, trap record and counters must match the model
   * - ``apbseq_run_halt``
     - BOOT written in the cycle before CTRL.RUN, CTRL.RUN and CTRL.HALT among
       writes and reads of other registers, RUN and HALT in consecutive
       transfers in both orders, and CTRL written with both bits while running
       and while halted. Every STATUS read must equal ``halted_o``, ``fatal_o``
       and ``err_irq_o`` as they stood in its setup phase, two CYCLES reads in
       a row while running differ by exactly 2 and while halted by 0, and PC,
       BUNDLES and the end state match the model

Random programs
---------------

A generator in the testbench draws legal bundles from weighted slot
syllables in random order, with illegal bundles and traps that a handler
skips, circular post-modify pointers on both AGUs and loops, runs them on
fixed seeds and compares each bundle with the model. The tests are named
``random_<flavour>_s<seed>`` (flavours ``alu``, ``mem``, ``vec``, ``mix``
and ``dma``). The ``dma`` flavour runs while DMA reads the data window and
writes above it, so that E1 holds, drain promotion and forwarding across
holds are exercised. Random interrupt lines beside the programs are not
written yet.

Stress programs
---------------

The stress generator (``dv/tests/ldsp_tests_stress.svh``) aims at the load
and store address path, the taken-branch redirect and both TCM arbiters at
once. Tests are named ``stress_<flavour>_s<seed>`` with the flavours ``mem``,
``branch`` and ``mix``, which differ in the weights of the program items, the
share of DMA on the program TCM and the mix of disturbances.

Each program is made of items drawn at random:

- a base, index or post-modify pointer written by the bundle just before or
  two before (SB ALU, MUL, VA scalar result, load, or a post-modify access)
  and used at once in offset, indexed or post-modify mode, with every address
  register kept valid by construction
- post-modify groups in linear, circular and bit-reversed mode, and mode
  changes by MTC followed at once by a post-modify access
- stores followed by loads of the same, overlapping and neighbouring words,
  and runs of unaligned vector and sub-word stores that fill the store
  buffer, so that loads hold in E1
- taken and not-taken branches, J chains, CALL, CALLR, JR and loop set-ups
  in the bundle after a held load or holding it, branch loops whose target
  lies in the line being fetched, hardware loops of both levels whose last
  bundle follows or holds a held load, and subroutines that return by JR

While the program runs, DMA streams reads and writes with full and partial
strobes into pages of both TCMs that the program does not use, in phases on
the data TCM, the program TCM or both, with short quiet phases between them.
Each phase ends when the port is idle, and every channel's longest wait is
compared with the same phase kind measured with the core halted. A wait more
than 16 cycles above it fails. Beside that, one process raises interrupt
lines, halts the core by ``halt_i`` and resumes it by ``run_i``, and injects
single correctable upsets through the APB injection registers. Registers,
accumulators and TCM words that the program reads are injected during a
short halt by CTRL.HALT, so that no read in flight races the flip and the
model learns of it exactly. TCM words that nothing reads are injected while
the core runs, so each injection meets fetch, the core access and DMA at its
bank, and DMA reads them back at the end. Each run ends with the end state,
both TCMs, the error log, the error counters and REPLAYS compared with the
model.

Every taken transfer is timed from the commits of the transfer and its
target. When neither of them replayed and no E1 hold, halt, program TCM DMA
phase or program TCM injection falls between five cycles before the transfer
commits and the commit of its target, the cost must be the specification's
two cycles when the transfer committed the cycle after the bundle before it,
and at most two otherwise, because a transfer that waits in R for an operand
of another slot may send its redirect while it waits. A
scalar load in a transfer bundle writes only registers that no R-stage
operand reads, so no target waits for it. The test prints the cost of every
kind with and without a hold. Loop-backs are timed and printed but not
checked, because the loop start may wait for a result of the loop end.

On the design with the address formed in R, the early redirect and the
registered program TCM DMA grant, all 20 seeds pass in ``make test``. The
longest DMA wait above the idle figure was 9 cycles, and every clean taken
transfer cost two cycles or less (``stress_dma_max_wait`` and the
``transfer cost`` lines of each log).

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Testbench
     - Covers
   * - ``dv/unit/fetch``
     - sequential streams, branches, loops and nested loops, transfers in a
       loop body, a squash at every cycle of a loop run, wrap at the top of
       the program TCM, straddling bundles, loop bodies that end in a
       four-syllable bundle without a stop bit at every line offset, random
       streams, DMA traffic and planted bit flips, replay of a fetched word
       with substitution of the corrected word (line-crossing bundles, loop
       bodies, a partial DMA write holding a bank at the replay), one replay
       for each of two or three flipped words in neighbouring bundles, one
       replay when a wrong-path bundle with a flipped word waits in a model
       of the D to R buffer or is dropped by the redirect with the buffer
       empty, program TCM repair, DMA-read rewrite, injection
       into the program TCM and the fetch buffer, scrub reads, and a partial
       DMA stream against redirects
   * - ``dv/unit/lsu``
     - vector accesses at every offset, scalar sizes, overlap holds, a full
       store buffer, exceptions, AGU modes, read errors, store-buffer entry
       upsets and parity, poison from DMA, random traffic with DMA and
       upsets, and the longest DMA wait against 16 cycles. Driven directly
       at the data TCM ports: repairs of correctable, clean and
       uncorrectable words, a DMA write between the finding and the repair,
       the rewrite after DMA reads, one- and two-bit injections, scrubber
       reads one at a time and back to back, two drains that each poison two
       words, and store-buffer injection into data and address words
   * - ``dv/unit/vmac``
     - read-out rounding, accumulate saturation, back-to-back chains, random
       operations with E1 holds and squashes, accumulator read errors,
       parity
   * - ``dv/unit/vector``
     - random vector ALU operations with E1 holds and squashes, and the five
       read ports of the vector file under random writes and single and
       double flips in every bit of a granule. A read must return the stored
       bits, flipped ones included, with the flags and syndrome of the
       granule
   * - ``dv/unit/secded``
     - the codec for K = 32, 40 and 64
   * - ``dv/unit/axi``, ``dv/unit/dma``
     - bursts of every type and size, strobes, DECERR and SLVERR, error
       events, the rewrite of a word that a DMA read found correctable,
       backpressure, throughput and reset in mid-burst
   * - ``dv/unit/apb``
     - the register map, access types, PSLVERR, the write strobes of the
       scrubber and injection registers, unaligned writes, transfers in reset
       and in the first cycle after it, and writes cut by reset in their
       access phase
   * - ``dv/unit/scrub``
     - the scrubber and injection units behind the APB slave, against a
       register-level model checked in every cycle: walk order and spacing
       at several intervals, bank backpressure, stop and resume, findings and
       event slots, flag and pass clears that meet a finding or a wrap,
       injection timing into every array, TCM grants, parity stages, out of
       range indices, disarm, an ARM write that meets a firing, random
       register traffic and reset in mid-walk
   * - ``dv/unit/common``
     - SRAM wrapper, macro models and synchronizer
   * - ``dv/unit/iss``
     - the reference model alone: SECDED columns, ALU, loops, memory, AGU,
       MACs, traps, ECC traps, replays with the replay limit, a second flip
       before the repair, secondary data-read errors and DMA read events
   * - ``dv/unit/tmr``
     - the triplicated store-buffer flags in the synthesized netlist
   * - ``dv/unit/ctrl``
     - the repair sequencer's request order, hold and merging of repeated
       words under random grant delays and a long-held head, the scalar
       file repair of correctable, uncorrectable and clean words, flop and
       control-word injection behind a write, two and three control-word
       upsets in one cycle, and error counting of scrubber, poison,
       control-word and replay events with the clear-first rule. The late
       count of control words past the report slots is checked against a
       counter clear in its own cycle and the cycle before, against an ELOG
       clear and a log written or not in the cycle before, and at saturation

Kernels against NumPy
---------------------

A 32-tap complex FIR over 512 samples, a radix-4 FFT and dot products run
from the data TCM, and the results are compared with NumPy using the
specified saturation and convergent rounding. ``dv/scripts/kernels.py``
computes the inputs and expected outputs with NumPy into ``dv/tests/cases``,
and ``kernel_fir``, ``kernel_dot`` and ``kernel_fft`` run the programs with
the commit checker on.

Target measurements
-------------------

Each measurement reports its number and fails when it misses the
specification's limit.

* MAC-slot use in the steady state of the FIR, from MACBUSY and CYCLES,
  against 85 % (``kernel_fir``).
* Cost of one correctable error on each kind of read, against 12 cycles
  (the ``replay_*`` tests, ``REPLAY_COST`` lines). At unit level
  ``dv/unit/fetch`` measures it for fetched words, counting the bundles
  after the replayed one.
* The longest refusal of a redirect fetch under a stream of partial DMA
  writes, against three cycles (``dv/unit/fetch``).
* DMA wait under continuous unaligned vector loads and stores against 16
  cycles, and the sustained rate against 128 MB/s (``dma_wait``, and at
  unit level ``dv/unit/lsu`` and ``dv/unit/axi``), again with the scrubber
  at INTERVAL 0 (``dma_wait_scrub``) and with injections and replays
  (``dma_wait_inject``). These count the wait at the AXI handshakes beyond
  the idle latency.
* The wait of every DMA beat at its TCM port against 16 cycles, and the
  read and write rate to each TCM against 128 MB/s (``ptdma_throughput``,
  lines ``dma_throughput_<tcm>_<direction>_mbps`` and
  ``dma_port_wait_<tcm>_<direction>``), and the program TCM port wait under
  a replay storm (``ptdma_replay_storm``, line ``ptdma_storm_max_wait``) and
  under redirects (``ptdma_redirects``, line ``ptdma_redirect_max_wait``).
* Scrubber pass time, idle against (INTERVAL + 1) cycles per word, and under
  core and DMA traffic as a figure only (``scrub_pass_time``, lines
  ``SCRUB_PASS_CYCLES``).
* Taken-branch cost (``scalar_branch_penalty``) and the issue rate
  (``scalar_issue_rate``).

Upset campaign
--------------

Each run (test ``campaign_s<seed>``) runs the FIR, the radix-4 FFT, the dot
products or a random program, and flips one bit at a random cycle. The seed
draws the kernel, the array, the word, the bit and the point of the run, in
this order. The run is first made once without an upset, which gives its
length from the start to the halt, and the upset cycle is then drawn from 20
to that length. The array is drawn in proportion to its bits:

.. list-table::
   :header-rows: 1
   :widths: 16 34 16 16 18

   * - Array
     - Words
     - Bits a word
     - Bits
     - Share
   * - DTCM
     - 16 banks of 1,024
     - 39
     - 638,976
     - 67.34 %
   * - PTCM
     - 4,096
     - 72
     - 294,912
     - 31.08 %
   * - VRF
     - 16 registers of 8 granules
     - 39
     - 4,992
     - 0.53 %
   * - STBUF
     - 8 entries of 9 data words and an address and mask word
     - 39
     - 3,120
     - 0.33 %
   * - ACC
     - 4 accumulators of 16 lanes
     - 47
     - 3,008
     - 0.32 %
   * - PIPE
     - 24 parity-covered registers (below)
     - 1 to 363
     - 1,372
     - 0.14 %
   * - SRF
     - 32
     - 39
     - 1,248
     - 0.13 %
   * - CTRL
     - 17 control registers, SCRATCH and the committed PC
     - 39
     - 741
     - 0.08 %
   * - FBUF
     - 4 lines of 2 words
     - 72
     - 576
     - 0.06 %
   * - SQUASH
     - 8 squash copies
     - 3 flops
     - 24
     - < 0.01 %
   * - REQ
     - replay request, 3 flop-file repair requests, 2 repair queue valid
       bits
     - 3 flops
     - 18
     - < 0.01 %
   * - VALID
     - 10 stage and slot valid bits of the SB slot, the MAC and the vector
       ALU
     - 1
     - 10
     - < 0.01 %
   * - HOLD
     - 6 E1 hold copies, built only with ``LDSP_HOLD_COPIES``
     - 3 flops
     - 18
     - < 0.01 %

The SQUASH, REQ, VALID and HOLD classes were added after the stored arrays.
A seed takes one of them with the share of its bits in a draw of its own,
made after the kernel, array, word, bit and point, so every older seed keeps
its draw. With the ``even`` option of ``campaign.sh`` every class is drawn
equally often.

The specification gives no width for the store-buffer address and mask
word, so it counts as 39 bits. The draw stays proportional for the store
buffer, although most of its bits belong to entries that are empty or to
data words past an entry's count at any given cycle. Most STBUF runs
therefore end overwritten, and the campaign exercises the correction of a
drained entry only in a few runs. The directed replay and injection tests
cover that correction with a full buffer.

A PIPE register is every flop under one parity bit or one compare,
including the parity flop, with the widths of the declarations. The stage
valid flags are not part of these registers and are flipped in the VALID
class instead. The top bit of the D to R register is its valid flag, so it is
left out as well.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Register
     - Fields
     - Bits
   * - ``dec_r``
     - ``bus_q`` without its valid bit, ``target_q``, ``dec_par_q``
     - 363
   * - ``iss_e1`` to ``iss_c``
     - ``ctl_<stage>`` of issue and its parity bit
     - 81 each
   * - ``sc_e1`` to ``sc_c``
     - ``ctl_<stage>`` of the SB slot and its parity bit
     - 67 each
   * - ``ls_e1``
     - ``ls_syl_e1``, ``ls_e1_par_q``
     - 30
   * - ``ls_e1_fields``
     - the registered address fields of E1 and ``ls_e1_fields_par_q``
     - 111
   * - ``ls_e1_overlap``
     - ``ls_overlap_e1``, ``ls_e1_overlap_par_q``
     - 9
   * - ``ls_e1_ptr``
     - ``ls_ptr_e1`` and its complement ``ls_ptr_copy_e1``
     - 64
   * - ``ls_e2`` to ``ls_c``
     - op, target register, pointer write and index, parity bit
     - 16 each
   * - ``vm_e1``, ``va_e1``
     - ``slot_syl_e1`` and its parity bit
     - 30 each
   * - ``vm_e2``, ``vm_e3``, ``vm_c``
     - control word, forward tag (E3), accumulator and read-out write
       fields (C), parity bit
     - 22, 26, 9
   * - ``va_e2``, ``va_e3``, ``va_c``
     - control word (E2), write enables and indices (E3, C), parity bit
     - 14, 12, 12

The upsets use the backdoor tasks of ``dv/tb/ldsp_upset.svh`` and land just
after the rising edge of the drawn cycle while the core runs:

* A register, accumulator or TCM upset flips one flop bit or one bit of the
  SRAM model's word. A bundle that read the word before that edge and
  commits after it used the old value, so the model is told of the flip
  only after every bundle past the array's read point has committed: R for
  the register files, E2 for the accumulators and the end of E1 for the data
  TCM. Any squash on the way ends this wait, because the squashed bundles
  read again. The stored word is then compared with the model's encoding.
  If it still holds the flip, the model takes it. If a write replaced it in
  flight, the model is not told and the run is overwritten. A data TCM word
  with a committed store still in the store buffer waits for the drain.
* A program word is checked in D, from the fetch buffer. The flip waits
  while its line sits in the fetch buffer or is being captured into it, so
  that no old copy is left ahead of D, and the model is told once the
  bundles in R to C have committed. The printed ``flip`` cycle includes this
  wait.
* A PIPE upset waits for a cycle in which its stage holds a bundle and then
  flips the drawn bit. A flip in a slot register whose bundle has no
  operation in that slot reaches no check, changes nothing and logs nothing.
* A control word is flipped in the drawn cycle.
* A SQUASH, REQ or HOLD upset inverts one flop of a voted triple in the
  drawn cycle, and a VALID upset one valid bit. The flop takes its input
  again at the next edge.
* The fetch buffer and the store buffer are reached through the APB
  injection, because the testbench has no backdoor path into them.

For the register files and the TCMs the class follows from the model, and
from TREC, ELOG and every ERRCNT read over APB against the model. The model
is not told of a PIPE, CTRL, FBUF or STBUF upset, so there the design's own
counter decides whether the upset was found. It must then hold at most one
event, logged under the right array with UE clear, with every other counter
and TREC as the model predicts. A control word upset must always be logged,
because every committed control word is checked in every cycle. A parity
upset refetches once for each event, a fetch-buffer upset replays at most
once, and no other upset replays or refetches. A VALID upset is judged as a
PIPE upset. A SQUASH, REQ or HOLD upset must log nothing beyond what the
model predicts, and must neither replay nor refetch. For the register files and
TCMs a run may replay at most once and never refetches.

Every program ends with a sweep that stores every scalar and vector register
and reads out every accumulator. A TCM word that nothing read by then is read
once more, by a scrubber pass on every tenth seed and by a DMA read on the
others, so every upset is either read or overwritten.

A run is classed as:

* corrected: the program read the upset word, the end state and the kernel
  outputs match, and the log and counters show the correction as predicted
* swept: a TCM word that the program never read was found and corrected by
  the closing scrubber pass or DMA read, with the log as predicted
* trapped: a precise ECC trap or the fatal halt, with the end state and log
  as the model predicts
* overwritten: the word was rewritten before any read, nothing was logged
  and the end state matches
* late: the program had ended before the flip, so nothing read it
* voted: a flop of a voted triple was flipped, and the run ended as the
  model with nothing logged
* silent: a commit, end-state or kernel-output difference
* log: the result matches but the log, the counters, the replay or refetch
  count or another check of the run differs
* hang: the core does not halt within the run's watchdog
* crash: no class was printed, or the test did not end with PASS after it

Only corrected runs count towards the requirement's 99.5 %. Swept, overwritten,
late and voted runs are left out of the runs whose upset was read, because the
program never read the word.

``make campaign`` (``dv/scripts/campaign.sh``, RUNS, FIRST and JOBS) builds
its own testbench in the ``campaign`` folder of BUILD, runs the seeds in
parallel and prints the counts per array. The test coroutines in that build
hold every inlined test task and are compiled without optimization, and the
design, checkers and model with -O2. Seeds 1 to 100 are in ``make test``.
A seed that fails is kept there as a named test with its draw spelled out
(``campaign_fetch_slot`` and ``campaign_acc_lane``). Four more named tests
place an upset on a read or a write in flight during the FIR loop: a program
word whose line is in the fetch buffer (``campaign_race_fetch``), a pointer
that a bundle in flight reads and post-modifies (``campaign_race_pointer``),
taps that the loop body in flight reads (``campaign_race_taps``) and an
output word whose committed store has not drained (``campaign_race_drain``).

Results
~~~~~~~

We ran seeds 1 to 10,000 with ``make campaign RUNS=10000 FIRST=1 JOBS=3`` on
revision 6b7ba8c, with the earlier campaign harness. That harness flipped
register files and TCM words while the core was halted between bundles, drew
the upset cycle of a random program from its first 700 cycles, and inverted
the parity flop of a PIPE register, weighting each of its 21 registers as
one bit, so no run hit a PIPE register. The runs took 77 minutes at three in
parallel.

.. list-table::
   :header-rows: 1
   :widths: 12 10 12 10 10 13 9 8 8 8 8

   * - Array
     - Runs
     - Corrected
     - Swept
     - Trapped
     - Overwritten
     - Late
     - Silent
     - Log
     - Hang
     - Crash
   * - DTCM
     - 6,734
     - 95
     - 6,524
     - 0
     - 115
     - 0
     - 0
     - 0
     - 0
     - 0
   * - PTCM
     - 3,127
     - 170
     - 2,957
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - VRF
     - 54
     - 41
     - 0
     - 0
     - 13
     - 0
     - 0
     - 0
     - 0
     - 0
   * - STBUF
     - 30
     - 1
     - 0
     - 0
     - 29
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ACC
     - 31
     - 28
     - 0
     - 0
     - 3
     - 0
     - 0
     - 0
     - 0
     - 0
   * - PIPE
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - SRF
     - 9
     - 8
     - 0
     - 0
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
   * - CTRL
     - 8
     - 8
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - FBUF
     - 7
     - 5
     - 0
     - 0
     - 2
     - 0
     - 0
     - 0
     - 0
     - 0
   * - All
     - 10,000
     - 356
     - 9,481
     - 0
     - 163
     - 0
     - 0
     - 0
     - 0
     - 0

The program read the upset word in 356 runs, and 356 of them ended
corrected, logged and identical to the model (100.00 %). No run was trapped,
late, silent, hung or crashed, and none ended with a log that differs from
the model. An earlier run of the same seeds had three such log runs, which
are kept as ``campaign_fetch_slot`` and ``campaign_acc_lane`` and pass since
their causes were fixed.

With the harness described above we ran seeds 1 to 10,000 with ``make
campaign`` in parts: ``RUNS=600 FIRST=1``, ``RUNS=1000 FIRST=601`` and
``RUNS=400 FIRST=1601`` with JOBS=2, then ``RUNS=500`` with JOBS=3 from
``FIRST=2001`` to 6,500 (revision a62ed92), and ``RUNS=3500 FIRST=6501`` with
JOBS=3 (revision aba322b, which changes only documents). Both revisions hold
the RTL from before the reset fixes of the data TCM and AXI responses and the
E3 decoder cut, which the campaign has not been repeated on.

.. list-table::
   :header-rows: 1
   :widths: 12 10 12 10 10 13 9 8 8 8 8

   * - Array
     - Runs
     - Corrected
     - Swept
     - Trapped
     - Overwritten
     - Late
     - Silent
     - Log
     - Hang
     - Crash
   * - DTCM
     - 6,631
     - 73
     - 6,449
     - 0
     - 109
     - 0
     - 0
     - 0
     - 0
     - 0
   * - PTCM
     - 3,210
     - 114
     - 3,096
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - VRF
     - 61
     - 41
     - 0
     - 0
     - 20
     - 0
     - 0
     - 0
     - 0
     - 0
   * - STBUF
     - 32
     - 2
     - 0
     - 0
     - 30
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ACC
     - 32
     - 21
     - 0
     - 0
     - 11
     - 0
     - 0
     - 0
     - 0
     - 0
   * - PIPE
     - 14
     - 11
     - 0
     - 0
     - 3
     - 0
     - 0
     - 0
     - 0
     - 0
   * - SRF
     - 11
     - 8
     - 0
     - 0
     - 3
     - 0
     - 0
     - 0
     - 0
     - 0
   * - CTRL
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - FBUF
     - 7
     - 5
     - 0
     - 0
     - 2
     - 0
     - 0
     - 0
     - 0
     - 0
   * - All
     - 10,000
     - 277
     - 9,545
     - 0
     - 178
     - 0
     - 0
     - 0
     - 0
     - 0

The program read the upset word in 277 runs, and 277 of them ended
corrected, logged and identical to the model (100.00 %). The closing
scrubber pass or DMA read found and corrected the upset of 9,545 more, so
all 9,822 runs whose upset was read ended corrected and logged. 178 upsets
were overwritten before any read and are counted apart. No run was trapped,
late, silent, hung or crashed, and none ended with a log that differs from
the model. The 14 PIPE runs gave 11 corrected and 3 overwritten, and 30 of
the 32 STBUF runs were overwritten. In the first 6,500 runs the flip of 6
PTCM runs waited for its line to leave the fetch buffer, by at most 139
cycles.

We then ran seeds 1 to 7,500 of the same harness on revision deb6216, which
holds the control redesign (voted hold and squash copies, registered squash
and replay, stage valid bits inside parity) but none of the later mends of
the front end, the error ranking, the arbiters and the reset. We ran them as
``dv/scripts/campaign.sh 500 FIRST`` with JOBS=2 for FIRST = 1, 501 and so on
to 7,001. Seeds 7,501 to 10,000 were not run.

.. list-table::
   :header-rows: 1
   :widths: 12 10 12 10 13 9 44

   * - Array
     - Runs
     - Corrected
     - Swept
     - Overwritten
     - Voted
     - Trapped, late, silent, log, hang, crash
   * - DTCM
     - 4,984
     - 57
     - 4,847
     - 80
     - 0
     - 0
   * - PTCM
     - 2,407
     - 86
     - 2,321
     - 0
     - 0
     - 0
   * - VRF
     - 46
     - 29
     - 0
     - 17
     - 0
     - 0
   * - STBUF
     - 25
     - 3
     - 0
     - 22
     - 0
     - 0
   * - ACC
     - 19
     - 12
     - 0
     - 7
     - 0
     - 0
   * - PIPE
     - 8
     - 8
     - 0
     - 0
     - 0
     - 0
   * - SRF
     - 7
     - 5
     - 0
     - 2
     - 0
     - 0
   * - FBUF
     - 2
     - 2
     - 0
     - 0
     - 0
     - 0
   * - CTRL
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
   * - HOLD
     - 1
     - 0
     - 0
     - 0
     - 1
     - 0
   * - All
     - 7,500
     - 203
     - 7,168
     - 128
     - 1
     - 0

All 203 upsets that the program read ended corrected, logged and identical
to the model (100.00 %), and the closing scrubber pass or DMA read corrected
and logged 7,168 more. No run was trapped, late, silent, hung or crashed, and
none ended with a log that differs from the model.

Because the proportional draw leaves the small arrays with few runs, we also
ran 600 runs of this harness drawn evenly over the arrays
(``dv/scripts/campaign.sh 600 20001 even``, seeds 20,001 to 20,600). They
gave 318 corrected, 125 swept and 157 overwritten runs, and none trapped,
silent, log, hung or crashed. The 65 PIPE runs gave 53 corrected and 12
overwritten, and 74 of the 75 STBUF runs were overwritten.

The SQUASH, REQ and VALID classes were first run with
``dv/scripts/campaign.sh 200 1 even`` on revision 3f17312, without the HOLD
class. The 200 runs gave 98 corrected, 29 swept, 36 overwritten and 37 voted
runs, and none trapped, late, silent, log, hung or crashed. By class:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Class
     - Runs
     - Outcome
   * - SQUASH
     - 17
     - 17 voted
   * - REQ
     - 20
     - 20 voted
   * - VALID
     - 12
     - 12 corrected, each with one PIPE event and one refetch

The proportional draw over the same seeds (``dv/scripts/campaign.sh 200 1``)
drew none of the new classes, whose 52 bits are 0.005 % of all bits, and gave
9 corrected, 190 swept and 1 overwritten run.

The store-buffer flags are triplicated in ``ldsp_tmr_reg``. The netlist
check in ``dv/unit/tmr`` synthesizes the store buffer, confirms three
distinct flops per flag bit and a voter, and injects into each copy of the
netlist to show that the vote masks it. ``make tmr-netlist`` runs the same
check on the store buffer cut out of the SG13G2 netlist of ``make synth``,
on the PDK cell models. A cell-model flop keeps its state in a primitive, so
there the copy's output is forced for one clock instead of flipped.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Test
   * - A correctable error in the last bundle of an inner loop on its final
       iteration
     - The loop-end bundle loads through a post-modified pointer, and only
       the word of its final iteration is correctable, for a single loop and
       for an inner and outer loop ending on the same bundle. The loop counts
       and successors after the replay must match the model
       (``replay_loop_end``).
   * - A sub-word store straddling two banks whose read-modify-write finds
       one word uncorrectable
     - Scalar stores are aligned, so here the case is a VST at an odd
       halfword, whose first and last words are partial and lie in two
       banks. One of them is made uncorrectable after the store's check read.
       That word is written with poison and the other normally, ERRIRQ is set
       and the log names the poisoned word (``replay_straddle_ue``).
       ``dv/unit/lsu`` also covers the word uncorrectable before the store
       (the store traps and writes nothing), and ``mem_ecc`` and
       ``replay_store`` cover the check read.
   * - A second upset during a replay
     - Flip a second bit in the same word between detection and the repair
       read. The bundle must trap with cause ECC and the hold on interrupts
       must end. A flip in another array replays once more, and a third
       correctable error traps (``replay_second_upset``).
   * - The scrubber, a DMA write and a draining store on one bank word in the
       same cycle
     - A byte store, a partial DMA write to two other bytes and the
       scrubber's read of the word, with a correctable flip placed after the
       store's check read. The word reached by the walk is stepped across the
       drain and the DMA beat. The trials are repeated with loads of other
       rows of the same bank right behind the store, which take the bank in
       E1 above the drain, the DMA beat and the walk, so all three wait on it
       in the same cycles. Every order must end with all written bytes,
       the flip corrected and clean check bits
       (``scrub_meet_drain_dma``). ``dv/unit/lsu`` drives the scrubber port
       itself and checks the grant order (DMA retry, drain, scrubber) and
       the merged word.
   * - An interrupt arriving while a bundle replays
     - Raise an enabled interrupt in each cycle from the detection on. It
       must be taken only after the replayed bundle commits, and before the
       next bundle (``replay_irq``, ``ctrl_replay_hold``, and
       ``replay_halt`` for a halt request).

Review cases
------------

Each finding of the design review has a test, listed with the finding. The
six cases found after the first review get these directed tests:

* Loop counts and PC protection: flips of the loop counts in fetch, the
  aligner and R, and of the committed control state, while a loop runs. Each
  must cause a refetch or a logged correction, and the loop must finish with
  the right count (``review_loop_count_upset``, ``review_ctrl_upset``).
* Secondary errors: a correctable flip in a load's base register with the
  word at the wrong address uncorrectable, and a correctable flip in a stop
  bit that runs the bundle on into an uncorrectable word. The correctable
  error must be handled and the other must not be logged
  (``review_addr_reg_ce``, ``review_stop_bit_ce``).
* Triplicated flags: the netlist check of ``dv/unit/tmr``.
* Branch into the loop-end line past the end bundle, with the loop end at
  every syllable of its line (``review_loop_branch_exit``,
  ``scalar_loop_exit`` and the transfers in a loop body of
  ``dv/unit/fetch``).
* Replay against a program TCM repair: a correctable error in a fetched word
  with a DMA partial write to the same bank, measuring the replay cost
  (``replay_ptcm_dma``, and ``dv/unit/fetch`` with the commit side
  modelled in the testbench).
* Trap record: an uncorrectable trap followed by a logged DMA read of a
  poisoned word before the handler reads TREC. TREC must still hold the trap
  (``review_trap_record``).

Model counterexamples
---------------------

Each counterexample that the models gave for an earlier rule becomes a
directed test, so that the RTL is shown to follow the rule that replaced it.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Counterexample
     - Directed test
   * - A scrubber that writes without holding the bank loses a DMA write
       landing between its read and write.
     - Scrubber pass over a data or program word with one flipped bit while a
       full or partial DMA write hits it, stepped over 13 cycles, then read
       back (``scrub_dma_write``). A replay repair meeting the scrubber on
       one word is ``scrub_meet_repair``.
   * - A repair from data kept with the bundle loses a DMA write landing
       between detection and repair.
     - A DMA read of a word with one flipped bit followed at once by a DMA
       write of it, and a load with one flipped bit whose word DMA writes
       before the bundle reaches C. Read back. Needs repair.
   * - A read-modify-write without poison turns a double error into a clean
       word holding garbage.
     - Poisoned or double-flipped word, then a partial DMA write, a sub-word
       store and a read. ``dv/unit/lsu`` has the DMA case. The top-level test
       is not written yet.
   * - A program TCM repair ranked above the replay fetch delays it by two
       cycles.
     - Fetched-word correctable error while a DMA partial write holds the
       program TCM bank, measuring the replay cost (``replay_ptcm_dma``,
       ``dv/unit/fetch``).
   * - An E1 operand without recapture loses a load result that commits
       while the consumer holds.
     - Load, then a consumer of its result in the next bundle, with a DMA
       beat on the consumer's bank so that E1 holds when the load is in C
       (``hold_forward_sweep``).
   * - An E2 accumulator read from the file only starts a MAC from a stale
       value after a one-cycle hold behind another MAC.
     - Two MACs on one accumulator in adjacent bundles, the second held one
       cycle in E1. ``dv/unit/vmac`` runs random holds in MAC chains, and
       ``hold_mac_chain_sweep`` forces the hold with DMA at top level.
   * - A loop setup that does not reload the fetch and aligner counts makes
       the aligner and R disagree on the first loop-back.
     - A loop setup inside the body of a running loop, then the first
       loop-back of the new loop. ``scalar_loops`` places a loop setup at
       each body position.
   * - A fetch loop-back regardless of the entry point makes fetch loop back
       after a branch from the loop-end bundle to the next bundle in its line,
       and fetch hangs without the restart on a miss.
     - ``scalar_loop_exit``.
   * - Without the PC check at C, an upset in the aligner count commits a
       wrong bundle.
     - ``review_loop_count_upset``.
   * - A redirect flag whose set wins over the clear of an issue in the
       same cycle outlives its bundle and drops the redirect of the next
       transfer.
     - Jumps to jumps, with and without a hold in front (``redirect_chain``).
   * - A replay hold that ends only at commit survives a trap of the
       replayed bundle.
     - Correctable error, then an uncorrectable one on the replayed bundle
       with an interrupt pending. The interrupt must be taken in the handler
       after RFT at the latest (``replay_second_upset``).

Timing redesign cases
---------------------

The registered squash, the registered bank decision and the D/R buffer move
control events by one cycle. These directed tests pin the cases where that
cycle could change an outcome or a figure. Each runs on the current RTL as
well as on the redesign.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Test
   * - A store four bundles behind a load that replays, with a taken branch
       right behind the store
     - The load P reads a correctable data word, the store S takes P's data,
       uses it as its base, or stores P's vector. S and the branch are
       squashed with P. Memory is read back by core loads after the branch
       and over AXI, and must hold the model's values, with nothing at the
       address the flipped pointer gives. The replay costs at most 12 cycles
       (``dr2_squash_side_effects``).
   * - Drain rate of whole-word vector stores
     - Groups of one to eight aligned vector stores in a row, each followed
       by a load of the last stored word, then loads of every stored line.
       The span from the first store's commit to that load's commit may
       grow by at most one cycle per added store, so the buffer drains one
       entry per cycle. The span of eight stores is reported
       (``dr2_drain_rate``).
   * - A data TCM repair that meets a scrubber fix and DMA on its bank
     - A vector load flags a correctable word in bank 7. The data walk at
       INTERVAL 0 fixes another word of bank 7, and its enable is moved over
       nine cycles so that the fix crosses the load's C cycle. A FIXED
       partial DMA write and a FIXED DMA read on bank 7 are queued at six
       offsets around the detection. Each run is measured against the same
       run without the load's error and must cost at most 12 cycles, and
       the worst case is reported (``dr2_dtcm_repair_dma``, 11 cycles at
       lead 34 with the DMA bursts queued one cycle before the detection).
   * - A program TCM error in a bundle that spans two lines, with the next
       bundle spanning the next two
     - Bundle A starts in an even line with its first program word
       correctable and ends in the next line, and bundle B runs into the
       line after. The shift of B's commit is measured without DMA and with
       a partial DMA beat on the even line bank at ten offsets around the
       detection, and must be at most 12 cycles
       (``dr2_ptcm_repair_next``).
   * - A taken branch held behind a load-use stall
     - The branch consumes a load, follows a consumer of it, or sits one
       bundle further back, so it waits in R, in the D/R buffer or in D.
       Every branch and target syllable of a line is used while full-beat
       DMA writes stream into the program TCM. Each penalty must be exactly
       2 cycles, measured as in ``scalar_branch_penalty``
       (``dr2_branch_in_buffer``).
   * - Bubbles from back-to-back squashes and E1 holds
     - Nine bundles in a row each read one upset scalar, vector or
       accumulator register and load from banks that FIXED DMA writes and
       reads keep busy, at four DMA phases. The log and counters must match
       the model, with no parity or refetch event and exactly the nine
       replays (``dr2_bubble_parity``).
   * - DMA against a full store buffer
     - Odd-halfword vector stores fill the buffer beside a vector load
       stream, while FIXED partial writes and FIXED reads hit banks of both
       streams. The core must halt within its run alone plus 32 cycles per
       memory access and end as the model, and no DMA beat may wait more
       than 16 cycles beyond its idle latency (``dr2_dma_starve``).

Voted control flops
-------------------

The squash, the replay and repair requests and the E1 hold reach every
consuming unit through a voted triple of its own (``ldsp_tmr_reg``, flops
``copy0_q`` to ``copy2_q``), and every stage and slot valid bit lies inside
its stage parity. These tests invert one such flop just after a rising edge
while a program runs. The flop takes its input again at the next edge, as
after a real upset.

The squash and request tests run one program: 30 four-slot bundles, a
load-use pair that leaves bubbles, one reader each of r15, v7, a1 and the
data word at 0x4100, and 30 more four-slot bundles. A flip to 1 lands in the
first cycle from cycle 40 after the start in which all three flops of the bit
are 0, so the prologue's serializing squash is past. A flip to 0 needs the
bit set, so a correctable upset of the word that the request serves is
planted before the start, and the flip lands in the first cycle in which all
three flops are 1. For a squash copy that is the replay's squash, the cycle
in which ``u_replay`` is set as well. Each run must end with the commit
trace, the end state, ELOG, TREC, every ERRCNT and REPLAYS as the model
predicts, with exactly one replay for a planted upset and none otherwise, and
with no trap or refetch. A test fails when a bit never reaches the value that
its flip needs within 3,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Flops
     - Runs
   * - ``tmr_squash_copies``
     - ``u_squash_<unit>`` in ``u_commit`` for commit, fetch, decode,
       issue, scalar, vmac, valu and lsu
     - 48: every flop 0 to 1, and 1 to 0 in a replay of r15
   * - ``tmr_replay_repair``
     - ``u_commit.u_replay``, ``u_repair.u_flop_req`` (bit 0 scalar, 1
       vector, 2 accumulator), ``u_repair.u_entry_v`` (bit 0 head)
     - 33: every flop 0 to 1, and 1 to 0 with a planted r15, v7, a1 or
       data word upset
   * - ``tmr_hold_copies``
     - ``u_hold_<unit>`` in ``u_lsu`` for lsu, issue, scalar, vmac, valu
       and errctl
     - 36: every flop 0 to 1 without DMA, and 1 to 0 while single DMA beats
       to bank 5 rows hold the program's bank 5 loads in E1
   * - ``tmr_valid_bits``
     - ``v_e1`` to ``v_c`` of ``u_scalar``, ``slot_v_e1`` of
       ``u_vmac.u_e1`` and ``u_valu.u_e1``, ``vm_v_e2`` to ``vm_v_c``,
       ``va_v_e2``
     - 20: every bit in a bubble and in a bundle

The second repair queue bit is set only while two TCM repairs are pending at
once, which one planted upset does not give, so it is flipped from 0 to 1
only. The hold copies are compiled into the testbench with the define
``LDSP_HOLD_COPIES``. Without it ``tmr_hold_copies`` fails at its start, and
it is not in ``dv/tests/ldsp_tests.list``.

A valid bit flip must end as the model, and it must either be found by the
parity check of its stage, with exactly one PIPE event and one refetch, or
change nothing and log nothing. Every other counter must stay as the model
predicts. The flip takes its bundle off the forward bus, or puts a stale one
on it, until C refetches. The bound assertions state the fault-free pipeline,
for example that a producer missing from the forward bus is squashed in the
next cycle, so they are switched off from the flip until the first squash
after it, for at most 30 cycles. The commit checker stays on throughout.

The valid flags of the D to R buffer, of issue and of the load-store unit
are not flipped yet, because their names are not settled.

On revision 3f17312 ``tmr_squash_copies`` (48 runs), ``tmr_replay_repair``
(33 runs) and ``tmr_valid_bits`` (20 runs) passed, together in 42 seconds of
simulation. All 20 valid bit flips were refetched with one PIPE event, and
none was masked. ``tmr_hold_copies`` has not run, because no build yet
contains the hold copies.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults, each as file, line, old
text, new text and the tests that must catch it. ``dv/scripts/mutants.sh
draw`` lists every line of the RTL outside ``rtl/top`` that carries an
operator of its fixed list, shuffles the list with a seeded stream and takes
lines in that order, at most two per file, until fifteen rows in control logic
and fifteen in datapath files are run. It picks each line's operator from the
list by row number. A draw may be restricted to a list of files. The first draw
(seed ``loughor-mutants-1``) covered the whole RTL. The second
(``loughor-mutants-2``) covered the units built since then (replay and
repair, the scrubber, injection, the APB port, both TCMs and fetch) and
added four rows, which brought the rows that are run to thirty. The lines of
rows 03 (load-store unit), 04 (decode) and 05 (data TCM) changed with the
timing work, so those rows left the table, and the third draw
(``loughor-mutants-3``) over the same three files added rows 35 to 37 in
their place.

``make mutants`` copies the tree for each joined row, applies the row and
runs its tests in order. The killing test is listed first, and the first
failure ends the row and passes it. A testbench watchdog counts as a
failure. A failed build, a wall-clock time-out or a missing test fails the
row. A test listed in ``dv/tests/known_fail.list`` is skipped, because it
also fails on the design itself. A row marked equivalent reruns its proof
instead, ``dv/mutants/mutant_<id>.sby`` where the row has one and
``dv/mutants/mutant_<id>.eqy`` otherwise, and the row fails unless every
SymbiYosys task passes or eqy reports the designs equivalent. New rows wait
until their tests pass on the design and then join. The two waived rows give their reasons in the table.

A row leaves the table only when it does not build or its line is gone. A
row whose old line is no longer in its file fails the run by name, whether it
is run or waived, and never passes or drops out silently. It is then removed
and a new draw under its own seed line tops the table up again. A table that
does not run thirty rows, or waives more than two, fails as well.

The copies share one ccache folder with the test builds. Every testbench is
verilated from paths relative to its tree and with ``--output-groups 0``, so
each copy gets the same C++ files as the test build, and a mutant recompiles
only the files that hold the code it changes. A mutant that changes a class
header, for example by making a signal constant, recompiles its whole
testbench. In ``make ci`` the tests run with coverage, so the mutants are
built with coverage too and find the objects of the test builds in the cache.

gcc never writes a precompiled header the same way twice, and with equal fast
and slow optimization levels the two headers of a Verilator build have one
compiler command. ``dv/scripts/objcache.sh`` therefore caches the slow header
under a namespace of its own. Without it the cache hands back one header for
both, and every object compiled against the other one misses.

``make mutants`` starts the top-level rows and the equivalence proofs first,
then the MAC rows and then the rest, ``JOBS`` rows at a time. In ``make ci``
it runs beside the top-level tests at a lower priority.

Rows 02 to 34 ran in the ``make ci`` run of the README on a clean clone of
the design before the timing work was merged, at ``JOBS=8`` and a load of 20
to 40 on 8 cores, after the tests of that run. A top-level row took 124 s to
257 s when its testbench came from the cache apart from its own module, and
400 s for row 09, whose change reaches a class header and so recompiles the
whole testbench. A load-store row took 39 s to 132 s, a MAC row 143 s to
324 s and an AXI, vector or fetch row 16 s to 34 s. A time-out is a failed
row, never a kill.

Rows 35 to 37 were drawn after that run and ran on the merged design with
``JOBS=3 LDSP_COVERAGE=1 bash dv/scripts/mutants.sh run 35 36 37``.

Row 37 survives the load-store testbench and is proved equivalent from reset
by ``dv/mutants/mutant_37.sby``, an induction step of the unit against its
mutant (smtbmc with yices) and of the data TCM with the bank set changed
while no request is made (abc pdr), each on a miter whose copies share their
registers. The step is checked by the solver. The base, that reset empties
E1 so the relation holds in the first cycle, is argued from the reset value of
``ls_v_e1``, which the step task asserts, and is not a separate run. Registers
without a reset are taken to power up alike in both copies. The E1 slot-valid
output is a second name of the E1 valid flop, so the wrapper ties its value
input to the E1 valid. Because the R request takes the E1 bank set while the
E1 hold is set, the step also assumes that no copy of the hold is set while
E1 is empty, and asserts that the next state keeps that. The proof passed in
142 s with ``JOBS=2 bash dv/scripts/mutants.sh run 37`` before the hold
became a flop. With the hold step it passed on a copy of the load-store
unit with the registered hold.

Row 06 (read_err) left the table when the mend that ranks an uncorrectable
read first among reads of one class rewrote its line, and row 39 was drawn in
its place with ``bash dv/scripts/mutants.sh draw loughor-mutants-5``. Row 39
was killed with ``bash dv/scripts/mutants.sh run 39``, and rows 02 and 37 were
proved equivalent again on the merged design with ``mutants.sh run 02 37``
(65 s with eqy and 241 s with SymbiYosys).

.. list-table::
   :header-rows: 1
   :widths: 8 16 12 16 48

   * - Row
     - Unit
     - Class
     - Status
     - Result
   * - 01
     - issue
     - control
     - waived
     - not run, waived
   * - 02
     - fetch
     - control
     - equivalent
     - proved equivalent by eqy in 91s
   * - 07
     - scalar
     - data
     - joined
     - killed by ``scalar_alu`` in 147s
   * - 08
     - scoreboard
     - control
     - joined
     - killed by ``scalar_hazard`` in 257s
   * - 09
     - decode
     - control
     - joined
     - killed by ``scalar_alu`` in 400s
   * - 10
     - commit
     - control
     - joined
     - killed by ``scalar_parity`` in 160s
   * - 11
     - lsu
     - control
     - joined
     - killed by ``dv/unit/lsu`` in 51s
   * - 12
     - loop_ctl
     - control
     - joined
     - killed by ``dv/unit/fetch`` in 25s
   * - 13
     - axi_wr
     - control
     - joined
     - killed by ``dv/unit/axi`` in 16s
   * - 15
     - vslot_e1
     - data
     - joined
     - killed by ``dv/unit/vmac`` in 145s
   * - 16
     - axi
     - control
     - joined
     - killed by ``dv/unit/axi`` in 18s
   * - 17
     - commit
     - control
     - joined
     - killed by ``random_vec_s1`` in 124s
   * - 18
     - vmac
     - data
     - joined
     - killed by ``dv/unit/vmac`` in 324s
   * - 19
     - valu
     - data
     - joined
     - killed by ``dv/unit/vector`` in 34s
   * - 20
     - vslot_e1
     - data
     - joined
     - killed by ``dv/unit/vmac`` in 322s
   * - 21
     - vmac
     - data
     - waived
     - not run, waived
   * - 22
     - agu
     - data
     - joined
     - killed by ``dv/unit/lsu`` in 39s
   * - 24
     - vperm
     - data
     - joined
     - killed by ``dv/unit/vector`` in 31s
   * - 25
     - agu
     - data
     - joined
     - had not finished when this table was written
   * - 26
     - scalar
     - data
     - joined
     - killed by ``scalar_loop_corners`` in 138s
   * - 27
     - vmac_acc
     - data
     - joined
     - killed by ``dv/unit/vmac`` in 144s
   * - 28
     - valu_lane
     - data
     - joined
     - killed by ``dv/unit/vector`` in 21s
   * - 29
     - srf
     - data
     - joined
     - killed by ``scalar_alu`` in 175s
   * - 30
     - vmac_rdo
     - data
     - joined
     - killed by ``dv/unit/vmac`` in 143s
   * - 31
     - ptcm
     - control
     - joined
     - killed by ``dv/unit/fetch`` in 16s
   * - 32
     - align
     - control
     - joined
     - killed by ``dv/unit/fetch`` in 33s
   * - 33
     - acc
     - data
     - joined
     - killed by ``dv/unit/vmac`` in 260s
   * - 34
     - acc
     - data
     - joined
     - killed by ``dv/unit/vmac`` in 147s
   * - 35
     - dtcm
     - control
     - joined
     - killed by ``dv/unit/lsu`` in 274s
   * - 36
     - decode
     - control
     - joined
     - killed by ``scalar_loops`` on the mutant's build, after ``scalar_illegal`` and ``scalar_bundles`` let it survive in 440s
   * - 37
     - lsu
     - control
     - equivalent
     - survived ``dv/unit/lsu`` after 283s, then proved equivalent by ``mutant_37.sby`` in 142s
   * - 39
     - apb
     - control
     - joined
     - killed by ``dv/unit/apb`` in 23s

Cover points
------------

The cover points are covergroups in ``dv/bind/ldsp_cover.sv``, bound into
the core, the issue stage and both TCM arbiters. Only the coverage build
compiles them, and its report gives the hits of every bin.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Covergroup
     - Bins
   * - ``cg_bundle``, ``cg_slot_order``
     - bundle length by slot set, and each slot at each position
   * - ``cg_opcode_sb``, ``cg_opcode_ls``, ``cg_opcode_vm``,
       ``cg_opcode_va``
     - each opcode of each slot, and each LS mode with each access size
   * - ``cg_scalar_pair``, ``cg_vector_pair``
     - each producer and consumer pair at distances 1 to 3
   * - ``cg_hold``
     - each E1 hold reason
   * - ``cg_forward``, R bus
     - each source of the scalar R bus, and each source at the load-store
       base and at the index, the post-modified pointer in E1 included
   * - ``cg_forward``, E1 buses
     - each scalar and vector source, also while E1 holds, at each E1
       operand, and the base and index passing E1 with each source their
       producer can still be in
   * - ``cg_acc_forward``
     - the E2 accumulator read from the file, from C and from E3, and the E3
       accumulate with and without the C forward
   * - ``cg_loop``
     - loop-back at each level, both levels ending on one bundle, a taken
       branch in the last bundle, count 0, a squash while a loop-end bundle
       is in flight
   * - ``cg_trap``
     - each trap cause, each interrupt line, the fatal halt, and a halt by
       pin, by register and by instruction
   * - ``cg_dtcm_arbiter``, ``cg_ptcm_arbiter``
     - each requester winning a bank, and each pair of requesters on one
       bank in one cycle
   * - ``cg_store_buffer``
     - the store buffer full, a drain promoted by a full buffer and by age,
       and a promoted drain granted
   * - ``cg_axi``
     - each AXI burst type and size, a partial strobe on each word, DECERR
       and SLVERR on reads and writes
   * - ``cg_error_log``
     - poison written by a drain, by a program DMA write and by a data DMA
       write, ELOG overflow, TREC overflow, and an error counter saturating

Two kinds of meeting cannot happen in this design, so they have no bin:

* A core access and the repair of a replayed bundle's word on one data TCM
  bank. The repair requests from t + 1 and is granted by t + 3, because only
  a held bank ranks above it, while E1 stays empty from the squash at t until
  the replayed bundle's access arrives at t + 5.
* The program walk and a fetch, a DMA beat or a repair on one program TCM
  bank. The walk presents its read only in a cycle in which none of them asks
  for the program TCM, so it meets only a held bank. A temporary monitor on
  the arbiter inputs counted 4,102 walk reads beside 42,157 cycles of fetch
  requests and 1,258 cycles of DMA requests in ``cover_ptcm_scrub``, and the
  walk never waited.

The base and index of a load or store are read in R by the address
generator, so their forwarding is covered on the R bus: every source at each
of the two ports, the post-modified pointer still in E1 among them. An R
sample counts only in the cycle its bundle issues and only for a port that
the bundle reads. The E1 network still matches the base and index to their
producer, although nothing uses the result. An R consumer issues only once
its producer is on the R bus, so by E1 the producer has moved on by at least
one stage and can no longer be in SB E2, load C or VA E3. The six E1 bins of
those sources at the base and index were dropped for this reason, which rests
on our reading of the issue stage's wait rule and on no proof, and the
``make ci`` run before the rewrite hit none of them. The base and index keep
E1 bins for the other six sources.

An error counter starts from 0 at reset and saturates only after 2^32
events, so ``cover_errcnt_saturate`` writes 0xFFFFFFFD into the SRF
counter's flops, in the way the upset tasks write flop bits (the counters
have no check bits), and gives the model the same count. Five correctable SRF
reads then replay through the normal path.

Coverage
--------

``make coverage`` builds the top-level testbench and the unit testbenches
with Verilator line and branch coverage and the covergroups
(``--coverage-line --coverage-user``), runs the top-level test list and the
unit testbenches, merges the data with ``verilator_coverage`` and reports the
lines and branches of every file under ``rtl/`` as lcov counts them from that
data. In ``make ci`` the test step itself runs instrumented, so every test
runs once, gives its pass or fail and leaves its data file, and the coverage
step only merges and reports. A line is hit when any of its coverage points is hit, and a line with
several points (both arms of an ``if``, a conditional operator) gives one
branch per point. Testbench files do not count.

The target is the specification's, 90 % of the lines and 90 % of the
branches, and every cover bin hit. A figure below 90 % fails the target, and
the report lists every line with a missed point, so that tests can be written
for it. A bin that is never hit fails the target unless
``dv/coverage/ldsp_cover_bins.waive`` lists it, one bin per line with the
reason it cannot be reached. A listed bin that is hit, or that does not
exist, fails too. The target also fails when a tool, a file, a result list
or a report section is missing or cannot be read, or when a run crashes or
writes no data. A test listed as a known failure may end without data.

Exclusions are the ``coverage_off`` lines of ``dv/coverage/ldsp_coverage.vlt``,
each under its reason, and the report prints the excluded source lines. Only
code that no input can reach is excluded. Today that is the two
elaboration-time functions that build the SECDED tables.

The one waived bin is ``cg_dtcm_arbiter.cp_core_hold``, a core access in E1
on a bank held by a read-modify-write. An access enters E1 only after its
banks won the decision in R (``dt_core_win_r``), which stands back from
every bank in ``rmw_hold_next``, and ``rmw_hold`` in the next cycle is
exactly that mask. The bin therefore needs the case that
``a_hold_keeps_bank`` and ``a_hold_known_ahead`` check in every run and that
the unbounded arbiter proof excludes.

The MAC unit testbench is not built with coverage, because its instrumented
build takes longer than CI allows. The top-level tests reach every line and
branch of the MAC files. The netlist check of ``dv/unit/tmr`` has no
Verilator model, and ``dv/unit/iss`` runs only the reference model, so
neither gives coverage.

Proofs
------

``make formal`` runs every SymbiYosys task of ``formal/proofs.list`` and
fails on any result other than a pass, unless the task is listed in
``dv/tests/known_fail.list`` and its proof found a counterexample. Each proved property is one clocked
expression in a bound checker under ``dv/bind``, because Yosys reads no
implication or sequence through ``read_slang``. The same text is therefore
proved by SymbiYosys and checked as a concurrent assertion in every run of
the top-level testbench. The arbiter checkers also run in the fetch and
load-store unit testbenches. The harnesses in ``formal/`` add only the
environment: reset in the first cycle, the port rules as assumptions, free
SRAM macro outputs, and covers that show each bound is reached.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Proof
     - Properties
     - Environment
   * - Data TCM arbiter (``ldsp_dtcm_arb_prop``)
     - at most one requester per bank and cycle, every bank works for exactly
       the granted requesters and the read-modify-write writes, the core
       access and the drain get each of their banks at the row they asked
       for or none, a held bank goes to nobody else, no DMA beat is refused
       more than 16 times, and a core request inside the banks kept for a replay never
       loses three decisions in a row. With
       ``ldsp_dtcm_ahead_prop``, every core and drain grant
       comes from the decision of the cycle before (the core with the bank
       set R asked for, the drain with the banks of the head it saw), a DMA
       beat that won the decision is granted in the next cycle, and every
       bank held in a cycle was known to be held when that cycle's grants
       were decided
     - ``ldsp_dtcm`` alone, with the SRAM macros and the code words that
       each bank captures and issues cut to free values (these feed only
       the macros and the read-modify-write merge). Core, drain, DMA and
       scrubber requests are free,
       and a DMA beat keeps its fields until granted. The load-store unit
       shows a core request in E1 only for an access that was granted its
       banks from R in the cycle before, with that bank set. The scrubber's
       position moves only on its grant, and its request may drop at any
       time. Replays (``cm_replay`` with a free bank set) come at least 9
       cycles apart, the core asks for no bank from ``cm_replay`` for four
       cycles, and a core request that loses while banks are kept is asked
       again with the same banks. The flag of an access waiting for older
       stores rises from six cycles after ``cm_replay`` after a cycle without
       a core request and falls after one with a request, and a granted drain
       shows the partial words it was decided with. Without upsets no read
       finds a correctable word and nothing asks for a repair or an
       injection. The ``upsets`` task adds correctable reads and repairs and
       injections, each held until granted and at least 8 cycles after the
       last of its kind. A repair is asked for only in the cycle after
       ``cm_replay`` and on a kept bank, and the replayed access of such a
       replay asks for exactly the kept banks.
   * - Program TCM arbiter (``ldsp_ptcm_arb_prop``)
     - at most one user per line bank and cycle, each bank busy exactly for
       its grants, a two-line read gets both banks at its two rows and
       nothing else runs, a held bank serves only a fetch between its read
       and write, no DMA beat waits 16 cycles, and an overdue beat keeps
       injections and repair-client writes off both banks and is granted
       once its bank is free and no replay or sequencer repair goes first
     - ``ldsp_ptcm`` alone, with the same rules. Fetch's request and its
       two-line flag come early from fetch's own read and the transfer in
       R, and a taken transfer only replaces the line, as the fetch unit
       forms them. A replay fetch is presented
       from the cycle after ``cm_replay`` until it is granted, as the fetch
       unit does, and in the ``upsets`` task replays come at least 8 cycles
       apart.
   * - Commit atomicity (``ldsp_commit_prop``)
     - no scalar, vector, accumulator, store or control register write
       without ``cm_commit_c`` (trap entry and a start from halt write only
       the PC and trap registers), and at a commit every write that the
       bundle carries happens, a loop setup as all three words
     - the whole core, every unit other than commit, the load-store unit
       and the MAC unit cut at the nets it drives, so that their outputs are
       free
   * - Replay progress (``ldsp_replay_prop``)
     - every bundle in C during a replay hold commits, traps, replays or is
       refetched unless the squash flop of that cycle drops it, no
       interrupt is taken during the hold, a bundle replays at most twice,
       and the hold lasts at most 20 cycles besides E1 holds
     - ``ldsp_commit`` alone with free control-register contents. The
       pipeline returns a squashed bundle to C within 9 cycles of the squash
       plus E1 holds, with the committed PC and no parity error, and no
       control word is injected. Read errors of the returned bundle stay
       free.

The return of a replayed bundle within 9 cycles of its squash plus E1 holds
is an assumption of the replay proof and an assertion in simulation, where the
real pipeline returns it. Each arbiter and replay proof has a bounded cover
task that reaches the longest wait or hold, so that the assumptions are
shown not to exclude it. The result of each proof, bounded or unbounded,
is in the README.
