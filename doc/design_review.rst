Loughor-DSP design review
=========================

The architecture was reviewed against the requirements by working concrete
cases through it. Every finding below has a failing case and a fix now in the
specification. DR-1 to DR-12 came from the review of the first architecture,
DR-13 to DR-18 from the review of the changes that followed, and DR-19 to
DR-25 from the review of the replay, repair, scrubber and injection plan, and
DR-26 to DR-34 from the review of the pipeline and arbiter changes made for
64 MHz timing. DR-35 to DR-39 came from the review of the plan that moves the
hold, squash, grant and issue decisions onto flops (bank decisions a cycle
ahead, the registered store-buffer head, the buffer between D and R, the
registered squash and replay, voted copies of the hold and squash), and
DR-40 to DR-47 from a second review of the same plan, in which the reviewer
worked the cases cycle by cycle and recomputed the budgets. DR-48 to DR-53
came from the review of the plan that gives the program TCM scrubber walk a
share of the line banks under loops, DR-54 to DR-57 from the review of
the plan that keeps the banks of a replayed access for it, DR-58 to DR-62
from the review of the plan that moves the APB register write enables onto
flops, and DR-70 to DR-75 from the review of the plan that stops the front
end on decode's registered full flag instead of its take. DR-61 is still
open and is listed in ``doc/known_issues.rst``. The last
column names the test or run that covers each one: a top-level test of
``dv/tests/ldsp_tests.list``, a unit testbench under ``dv/unit``, or a
Murphi model, which also checks the rule that the fix replaced and finds the
failing case with it.

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A load whose base register arrives by forward from C holds one cycle
       in E1 because DMA wins its bank. Next cycle the producer has committed,
       no stage holds the value, and the load uses the stale R-stage read.
     - high
     - E1 operand registers recapture every forwarded or committed value
       while E1 holds, and the address and bank set are latched in the first
       E1 cycle.
     - ``hold_forward_sweep``, ``random_dma_s1``, ``model/ldsp_pipeline.m``
   * - DR-2
     - A taken branch in a one-line loop discards fetched copies of the line
       but not the decrements fetch made for them, so fetch leaves the loop
       early while the aligner loops back.
     - high
     - R keeps a third count, updated when a loop-end bundle issues, and a
       redirect from R reloads the fetch and aligner counts from it.
     - ``scalar_loops``, ``dv/unit/fetch``, ``model/ldsp_pipeline.m``
   * - DR-3
     - The scrubber reads a program word, DMA writes it, and the scrubber
       writes the old value back with valid check bits.
     - high
     - Every program TCM read-modify-write holds the bank from read to
       write, and the scrubber writes only a word it found correctable.
     - ``model/ldsp_bankword.m``, ``dv/unit/fetch`` (program TCM fix path),
       ``scrub_dma_write``, ``scrub_meet_drain_dma``
   * - DR-4
     - Back-to-back odd-halfword vector stores drain at one per three cycles
       but arrive at one per cycle, and the store buffer overflows.
     - high
     - A store holds in E1 while no entry is free, and the buffer has eight
       entries.
     - ``mem_store_buffer``, ``dv/unit/lsu``
   * - DR-5
     - A branch to a line-crossing bundle needs a second fetch and costs
       three cycles, and a two-bundle loop over three lines loses a cycle per
       iteration.
     - high
     - Even and odd line banks, and every redirect reads the target line and
       the next in one cycle.
     - ``scalar_bundles``, ``scalar_branch_penalty``, ``dv/unit/fetch``
   * - DR-6
     - A MAC holds one cycle in E1 behind a MAC on the same accumulator. It
       reads the file in E2 before the older MAC commits, and in E3 the
       forward finds a bubble, so the older products are lost.
     - high
     - Forwarding by producer identity at E1, the E2 accumulator read and
       the E3 accumulate, and the E2 read also takes the value in C.
     - ``hold_mac_chain_sweep``, ``vec_mac_chain``, ``dv/unit/vmac``,
       ``model/ldsp_pipeline.m``
   * - DR-7
     - A load reads a word with one flipped bit, DMA then writes the word,
       and a repair from the data kept with the bundle writes the old value
       back. The same happens for a DMA-read rewrite racing a drain, a
       program word kept from D, and a forwarded accumulator.
     - high
     - A repair re-reads, corrects and writes while holding the bank, and
       writes only if the re-read is still correctable. Kept data is never
       written, and a read replaced by a forward raises no error.
     - ``replay_second_upset``, ``replay_dma``, ``replay_reset``,
       ``model/ldsp_bankword.m``, ``dv/unit/fetch`` (program TCM repair and
       DMA-read rewrite)
   * - DR-8
     - A flipped address bit in a committed store-buffer entry lets a
       younger load to the original address miss the overlap and read the
       old value, and parity cannot say which word to poison.
     - high
     - SECDED on entry address and masks, an entry with a non-zero address
       syndrome overlaps everything, and the flags and pointers are
       triplicated and voted.
     - ``dv/unit/lsu``
   * - DR-9
     - After a drain poisons a word, a partial DMA write or a scrubber
       rewrite re-encodes it, and garbage becomes a valid code word.
     - high
     - One poison rule for every read-modify-write, the scrubber leaves an
       uncorrectable word alone, and poison stays uncorrectable after one
       more flip.
     - ``dma_poison``, ``scrub_dtcm``, ``scrub_ptcm``,
       ``weak_drain_poison``, ``dv/unit/lsu``, ``dv/unit/secded``,
       ``model/ldsp_bankword.m``
   * - DR-10
     - A program TCM correctable error repairs first and refetches at
       t + 4, so a line-crossing bundle or a DMA read-modify-write pushes
       the replayed commit past t + 12.
     - high
     - Refetch at t + 1, the fetch buffer substitutes the corrected word,
       the repair follows, and DMA and the scrubber stay off the port until
       the replayed lines are in.
     - ``replay_fetch``, ``replay_ptcm_dma``, ``dv/unit/fetch`` (commit
       modelled in the testbench)
   * - DR-11
     - A second upset makes the replayed bundle trap, and the interrupt and
       halt hold waits for a commit that never comes.
     - medium
     - The hold ends when the replayed bundle commits or traps.
     - ``replay_second_upset``, ``replay_irq``, ``replay_halt``,
       ``ctrl_replay_hold``, ``model/ldsp_pipeline.m``, the hold assertions
       of ``dv/bind/ldsp_repair_sva.sv``
   * - DR-12
     - A DMA beat can lose every cycle to a promoted drain, and loop-back
       redirects can starve DMA on the program TCM, breaking the 16-cycle
       bound.
     - medium
     - A DMA beat that lost once ranks above the promoted drain, and on the
       program TCM a beat that lost twice ranks above a redirect fetch.
     - ``dma_wait``, ``dv/unit/lsu``, ``model/ldsp_bankword.m``
   * - DR-13
     - The front-end loop counts, fetch PC and committed PC are unprotected,
       so an upset in the aligner's count exits a loop early and no check
       sees it.
     - high
     - The committed PC and control registers are SECDED code words, and C
       checks every bundle's PC against the successor derived from
       committed state.
     - ``review_loop_count_upset``, ``review_ctrl_upset``,
       ``model/ldsp_pipeline.m``
   * - DR-14
     - A correctable error in an address register or an earlier fetched word
       is overtaken by an uncorrectable error in a data read or a later word
       at an address never meant to be read.
     - medium
     - Such secondary errors are ignored and the correctable one is handled.
     - ``review_addr_reg_ce``, ``review_stop_bit_ce``, ``replay_addr_reg``
   * - DR-15
     - Synthesis merges the identical triplicated store-buffer flags, so one
       upset defeats the vote.
     - high
     - The copies sit in a kept wrapper (``ldsp_tmr_reg``), and an injection
       check on the netlist confirms three copies remain.
     - ``dv/unit/tmr`` (netlist check)
   * - DR-16
     - A branch out of a loop into the loop-end line past the end bundle
       makes fetch loop back while the aligner never does, and fetch hangs.
     - high
     - Fetch loops back only when its path entered that line at or before
       the loop-end bundle, and restarts at the aligner's PC on a miss.
     - ``review_loop_branch_exit``, ``scalar_loop_exit``, ``dv/unit/fetch``,
       ``model/ldsp_pipeline.m``
   * - DR-17
     - A program TCM repair ranked above the replay's redirect fetch pushes
       the replay cost past 12 cycles.
     - medium
     - The replay's redirect fetch ranks above the repair, which starts after
       that fetch is granted.
     - ``replay_ptcm_dma``, ``model/ldsp_bankword.m``, ``dv/unit/fetch``
   * - DR-18
     - A later logged event overwrites the record of an uncorrectable trap
       before software reads it.
     - medium
     - A separate trap record (TREC) is written only by a precise ECC trap
       and held until software clears it.
     - ``review_trap_record``
   * - DR-19
     - A replayed load waits in E1 behind a burst of partial DMA writes to its
       bank. Each beat loses to the previous beat's hold, is promoted as a
       beat that lost, and outranks the core, so the load waits for the whole
       burst and the 12-cycle replay bound fails.
     - high
     - A DMA beat is promoted only after it lost to the core access or a
       drain. While the core access waits for a held bank, no lower-ranked
       requester starts a read-modify-write on any bank it needs.
     - ``replay_dtcm_dma``, ``dv/unit/lsu`` (a load against a stream of partial
       DMA writes)
   * - DR-20
     - Partial DMA writes that alternate between the two program TCM line
       banks keep one of them held at all times, and a redirect fetch, which
       needs both, is never granted.
     - high
     - A redirect fetch that has waited three cycles reserves both line
       banks, and no new hold starts on either.
     - ``replay_ptcm_dma``
   * - DR-21
     - A read-modify-write or an injection on a program TCM line bank in the
       detection cycle delays the replay's redirect fetch by up to three
       cycles, which the replay budget left out.
     - medium
     - DMA and injection stay off the program TCM from the detection cycle
       until the replayed lines are in, and the stated bound includes the
       replay fetch's wait.
     - ``replay_ptcm_dma``
   * - DR-22
     - Reset asserted during a TCM read-modify-write drops the write after
       the injection was already reported, and the specification said reset
       leaves TCM contents unchanged.
     - medium
     - A read-modify-write in progress at reset is abandoned and the word
       keeps its old value. A reset edge inside the macro's setup window is
       not covered, which the known issues list.
     - ``replay_reset`` (repairs cut by reset)
   * - DR-23
     - A 64-bit DMA read that finds two correctable words, or the scrubber
       finding correctable words in successive reads, needs more rewrites
       than the repair clients can hold.
     - medium
     - The DMA rewrite client holds both words of a beat, and no further DMA
       read is granted while it is full. The scrubber waits for its fix slot
       before its next read.
     - ``replay_dma`` (two words of one beat), ``dv/unit/lsu`` (DMA reads and
       scrubber reads back to back on correctable words)
   * - DR-24
     - A DMA beat waits behind a promoted drain, a replay repair, a DMA
       rewrite, a scrubber fix and an injection on one bank, 18 cycles in all.
     - low
     - A DMA beat that has waited eight cycles ranks above the injection and
       the DMA rewrite and scrubber fix clients. Only the replay repair and a
       hold already in progress stay above it.
     - ``dv/unit/lsu`` (a DMA beat against back-to-back injections), and
       the wait bound checked in ``ldsp_dtcm_sva``
   * - DR-25
     - One cycle can produce four poison events: the two edge words of a
       straddling drain and two partial words of a DMA beat. Two event
       slots lose two of them from ERRCNT.
     - low
     - The drain and the DMA port each report up to two words per cycle in
       their own event slots, and every slot counts in ERRCNT.
     - ``dv/unit/lsu`` for the drain, ``weak_dma_merge`` for a DMA beat
   * - DR-26
     - A load held in E1 because it overlaps an older store keeps requesting
       its banks. The core access outranks the drain, so the store it waits
       for never drains and the pipeline deadlocks.
     - high
     - The E1 request is masked by the registered overlap (overlap vector AND
       entry still valid) and by a store finding no free entry. A bound
       checker asserts that a committed head entry drains within 32 cycles.
     - ``e1time_held_drain``, ``e1time_store_in_e1``, ``e1time_subword``, the
       drain bound in ``ldsp_lsu_sva``
   * - DR-27
     - The address, bank set, rows, lanes, pointer and overlap vector
       registered from R into E1 are unprotected, so one upset reads a wrong
       word or commits a wrong pointer silently.
     - high
     - R generates two parity bits over the new E1 fields (one over the
       overlap vector). A mismatch when the access leaves E1 flushes and
       refetches like any parity error. A flipped store address is caught
       before commit, so its entry is discarded and never drains.
     - ``e1time_upset`` (overlap vector, address, pointer, read flag, bank
       set of held loads, address of a held byte store)
   * - DR-28
     - Inputs of the address generator other than the base and the index
       (increment, circular base and length, bit-reverse width) are read in R
       but are not R consumers, so an access right after their producer uses
       old values.
     - high
     - None needed. The increment is an immediate, and AM, AB and AL change
       only through MTC, which serializes, so the access behind it is
       refetched and reads the committed value. The instruction set states
       this.
     - ``e1time_circ_chain`` (MTC of AL0 right before a circular access),
       ``e1time_indexed``, ``e1time_base_stall``
   * - DR-29
     - The redirect-sent flag can be set and cleared in one cycle and is not
       cleared when R empties, so in a jump-to-jump chain the second redirect
       is lost and the fall-through bundle commits.
     - high
     - The flag belongs to the bundle in R. It clears whenever R takes a new
       bundle or a bubble, on a squash and at issue. A redirect refused by
       the program TCM is kept by fetch until granted.
     - ``redirect_chain``, ``redirect_squash``, checkers ``a_sent_cleared``
       and ``a_redirect_once`` in ``ldsp_scalar_sva``, the pipeline model's
       wrong-flag counterexample
   * - DR-30
     - The early redirect waits for the whole bundle's stall, so a branch
       bundle whose load base was produced just before costs three cycles
       instead of two.
     - medium
     - The redirect waits only for the operands of the branch slot
       (``iss_sb_ready_r``). The squash is also taken off the redirect
       request and wins in the fetch address select instead.
     - ``redirect_sw_loop`` (a three-bundle software loop takes five cycles),
       ``redirect_squash``
   * - DR-31
     - The target PCs that D prepares and the redirect flag are unprotected
       control state, so an upset sends fetch down a wrong path that commits
       silently.
     - high
     - The targets travel under the existing D-to-R parity bit. A wrong flag
       leads to a bundle whose PC fails the successor check at C, which
       already compares against the target carried with the bundle.
     - ``redirect_upset``, ``review_loop_count_upset``. The case of a flag
       cleared in error is argued, not tested
   * - DR-32
     - With the program TCM grant acknowledged one cycle late, a DMA request
       still asserted in the cycle after its grant is granted twice,
       duplicating one beat and losing another.
     - medium
     - None needed. Each AXI channel feeds its TCM port from a two-beat
       queue, and the cycle after a grant presents the next beat, never the
       granted one, so a channel still moves one beat per cycle. A refused
       beat keeps its port unchanged, which a checker asserts.
     - ``dv/unit/axi`` (256 beats in 256 cycles), ``dma_bursts``,
       ``ptdma_redirects``, checkers in ``ldsp_axi_sva``
   * - DR-33
     - An overdue partial DMA write reserves its program TCM bank, and the
       reservation also blocks its own read-modify-write, so the write
       channel hangs.
     - medium
     - The reservation keeps other requesters' read-modify-writes off the
       bank. The beat's own starts at its grant, and the reservation starts
       only when the beat has waited eight cycles.
     - ``ptdma_replay_storm`` (partial writes among injections and replays),
       ``formal_ldsp_ptcm_arb_upsets``
   * - DR-34
     - The overdue program TCM DMA rank is said to copy the data TCM rule but
       ranks the beat above every repair, which leaves the replay's own
       repair, and so the replay bound, unstated.
     - low
     - The repair sequencer's repair ranks above the overdue beat, and the
       DMA rewrite and scrubber fix repairs and injections below it. The DMA
       wait bound is then 15 cycles, proved with upsets.
     - ``formal_ldsp_ptcm_arb_upsets`` (depth 32), ``replay_ptcm_dma``,
       ``ptdma_replay_storm``
   * - DR-35
     - Bundle k stores to word p and k + 1 loads p. With the bank decision
       made in R, the load's overlap check sees the store buffer without
       k's entry, which is only written at the end of that cycle, so the
       load reads the old word and commits it.
     - high
     - The overlap and free-entry checks made in R also count the store in
       E1 from its E1 registers.
     - ``timing_store_load``, ``timing_store_load_full``,
       ``model/ldsp_bankword.m`` (its old-rule constant finds the case)
   * - DR-36
     - A scrubber read-modify-write holds a program TCM line bank from t to
       t + 2, the repair of a fetched word then holds it to t + 5, and the
       replay's redirect read waits behind both, so one correctable program
       word costs 13 or 14 cycles.
     - high
     - The replay's redirect read ranks above its own repair, and the repair
       starts only after that read, because the fetch buffer substitutes the
       corrected word.
     - ``timing_ptcm_hold``, ``replay_ptcm_dma``, ``formal_ldsp_ptcm_arb_upsets``
   * - DR-37
     - X replays on a correctable r5. With the squash registered, X + 1
       reaches C in the next cycle with the same flag, or with an interrupt
       pending, and C takes a second replay or the interrupt with the PC of
       X + 1 saved. X never runs again and the log shows two corrections for
       one upset.
     - medium
     - The squash flop masks every outcome of C in its cycle (commit,
       replay, repair, refetch, trap, interrupt and halt entry, log and
       counters), and the interrupt and halt wait of a replay starts with
       the decision.
     - ``timing_double_read``, ``timing_dr_irq``, ``ctrl_replay_hold``,
       ``model/ldsp_pipeline.m`` (its old-rule constant finds the case)
   * - DR-38
     - One upset sets the vector ALU's copy of the E1 hold while the other
       copies are clear, so bundle k's vector operation stays in E1 and
       travels on with k + 1. Every parity is valid and the PC check passes,
       so both bundles commit wrong results. A flipped copy of the squash
       splits a bundle the same way.
     - high
     - Every copy of the hold and the squash, and the replay and repair
       request flops, is a voted triple. Stage and slot valid bits sit
       inside their stage's parity, and the parity check in C is not
       qualified by a valid bit.
     - ``tmr_squash_copies``, ``tmr_hold_copies``, ``tmr_replay_repair``,
       ``tmr_valid_bits``, ``dv/unit/ctrl``, ``dv/unit/tmr``
   * - DR-39
     - The taken branch must drive the program TCM address in its own R
       cycle, and the load-store address formed in R must reach the data
       TCM's bank decision. Both cross units late in the cycle, so an SDC
       that treats every unit input as early passes each unit run while the
       real path is never timed.
     - high
     - These two paths are the named exceptions to the flop-to-flop rule.
       The program TCM decides its redirect grant a cycle ahead from the
       transfer in R, so only the target select is late, and the layout SDC
       gives the ports on both paths their own delays from a stated split of
       the period.
     - ``make unit-timing`` on ``ldsp_fetch``, ``ldsp_ptcm``, ``ldsp_lsu``
       and ``ldsp_dtcm`` (``doc/timing.rst``)
   * - DR-40
     - P replays on a correctable data word. In the squash cycle, S (a store
       four bundles behind P) is in E1 and takes a store-buffer entry, and a
       taken branch B behind it redirects from R. If either acts, a squashed
       store stays in the buffer or fetch follows B instead of the restart.
     - high
     - Each unit's own squash copy flushes its stages in that cycle. Issue
       does not issue, the load-store unit withdraws its R bank request and
       allocates nothing, and the restart from C ranks above a redirect from
       R in fetch.
     - ``dr2_squash_side_effects``, ``timing_branch_squash``,
       ``redirect_squash``, assertions in ``ldsp_fetch_sva``
   * - DR-41
     - The drain is granted entry k for the next cycle and the head register
       moves on to k + 1, so the write of k in that cycle finds k + 1's rows
       and bank set. Holding the head until the write instead halves the
       drain rate.
     - high
     - The store buffer registers the head entry and the one behind it, each
       with its own check bits, so whole-word entries drain one per cycle.
     - ``dr2_drain_rate``, ``mem_store_buffer``, ``dv/unit/lsu``
   * - DR-42
     - P's vector load flags a correctable word in bank b while a scrubber
       read-modify-write holds b. A partial DMA write and a DMA read to b
       arrive after the detection, rank above the core access once they
       have lost, and run ahead of the replayed load, which then commits 13
       cycles late, or 14 with the registered replay.
     - high
     - The banks of the replayed access are kept for it, so that it ranks
       just below the repair there (DR-54 to DR-57).
     - ``dr2_dtcm_repair_dma`` (11 cycles), ``bounds_dtcm_replay_traffic``
   * - DR-43
     - A fetched word of bundle A in line L is corrected, and the program TCM
       repair of L then holds its bank while the bundle behind A needs line
       L + 2 from the same bank, so that bundle commits late.
     - medium
     - None in the RTL. The repair starts only after the replay's redirect
       read, and the measured worst case is 11 cycles with a partial DMA
       beat on the line bank, inside the limit of 12.
     - ``dr2_ptcm_repair_next``, ``timing_ptcm_hold``
   * - DR-44
     - The bank grants are now flops. An upset that moves a bank's grant to
       another requester makes the bank read or write the wrong word, and
       the code checks it as valid.
     - high
     - Partly fixed. The core grant is carried by the voted hold copies, and
       the repair, rewrite, fix, injection and drain grants back off any bank
       that the E1 access or a held write is using, so one upset can delay a
       requester but cannot put two on one bank. The grant flops themselves
       are not voted, which is listed in the known issues.
     - ``dv/bind/ldsp_dtcm_sva.sv`` (one owner per bank), ``tmr_hold_copies``
   * - DR-45
     - A branch waits in the D to R buffer behind a stalled bundle. A
       redirect grant made from the branch while it is in the buffer is
       wasted, and none is made in the cycle the branch resolves, so the
       branch costs three cycles under program TCM DMA traffic.
     - medium
     - Fetch asks for the two-line read only while the transfer is in R,
       from decode's R registers, so the grant always belongs to the bundle
       that resolves.
     - ``dr2_branch_in_buffer``, ``timing_dr_redirect``
   * - DR-46
     - With the parity check in C no longer qualified by a valid bit, a
       squash that only clears the valid bits leaves bubbles with bad
       parity, and C refetches on every one of them.
     - medium
     - Every bubble made by a squash or behind a held E1 takes parity from
       its own fields, and every field under a stage parity resets to a
       consistent value.
     - ``dr2_bubble_parity``, ``tmr_valid_bits``, ``inject_pipe``
   * - DR-47
     - A core access or drain that is granted whole or not at all, and
       blocked on one bank, still denies its other banks to DMA beats. Those
       beats then rank as having lost, and beats on both channels can keep
       the drain or the core access from ever winning.
     - medium
     - A DMA beat that finds its bank idle after the decision takes it in
       its own cycle. The bank-word model bounds the wait of the core access
       and the drain at 9 cycles beside the DMA bound.
     - ``dr2_dma_starve``, ``model/ldsp_bankword.m``
   * - DR-48
     - A one-bundle loop whose bundle holds a branch that is never taken
       asks for a two-line read in every cycle. With the walk ranked below
       the two-line read of a transfer in R, it is never granted, and the
       same holds for straight code with a branch in every bundle.
     - high
     - A walk that has waited 63 cycles takes its bank from every fetch read
       except the replay's, a redirect refused three times and the two
       one-line reads after a two-line read, so a transfer in R no longer
       holds it off. The guaranteed rate is one word in INTERVAL + 66 cycles.
     - ``formal/ldsp_ptcm_arb.sby`` (``p_walk_first``, ``p_walk_bound``),
       ``bounds_ptcm_scrub_loop``
   * - DR-49
     - With the walk on, a one-bundle loop loses fetch reads to it, so
       iterations are no longer free.
     - high
     - Partly fixed. The walk takes a bank from fetch only after 63 cycles
       of waiting, so a loop loses at most one read in 64 cycles, and only
       when fetch leaves the walk's bank busy in every one of them. A loop
       buffer that issues the body without reading the program TCM again
       would remove the cost, but it changes fetch and the aligner and was
       not done. The cost is stated in the specifications and listed in the
       known issues.
     - ``bounds_ptcm_scrub_loop`` (loop cycles with and without the walk),
       ``kernel_fir``
   * - DR-50
     - A late walk takes the one-line read right after a taken transfer's
       two-line read. The second target bundle crosses into that line, so
       the transfer costs three cycles.
     - medium
     - The late walk yields to the one-line reads of the two cycles after
       any two-line read. It can still take a transfer's own two-line read,
       because the arbiter decides before the transfer resolves and a
       branch in every bundle must not hold the walk off (DR-48). That case
       costs one cycle at most once in 64 cycles, with the walk on, and is
       stated in the specifications.
     - ``formal/ldsp_ptcm_arb.sby`` (``p_walk_first``),
       ``scalar_branch_penalty``
   * - DR-51
     - The planned ``fe_claim_f1`` from fetch would have carried decode's R
       registers through fetch into the arbiter's walk decision.
     - medium
     - Dropped. The walk ranks use only the arbiter's own flops and the
       request signals it already had, and fetch is unchanged.
     - ``make lint``, ``make elab``
   * - DR-52
     - Under a continuous DMA stream the walk gets no idle-bank grant, and
       an aged walk takes the bank fetch is reading, so straight code loses
       fetch reads.
     - medium
     - A walk that has waited 15 cycles first takes a bank that fetch leaves
       idle from a DMA beat that has not lost. It takes a bank from fetch
       only at 63 cycles, which straight code never lets it reach without
       DMA beats that have lost.
     - ``formal/ldsp_ptcm_arb.sby`` (``p_walk_takes_dma_aged``,
       ``p_walk_takes_fetch_late``), ``dma_wait_scrub``, ``scrub_pass_time``
   * - DR-53
     - The plan's figures for a loop whose body lies in one line assume a
       one-line loop-back read, while a loop-back was taken to read two
       lines.
     - low
     - No change to the design. A loop-back reads the start line alone when
       the body lies in one line, and the microarchitecture now says so.
     - ``bounds_ptcm_scrub_loop``
   * - DR-54
     - A scalar register error in the base of ``lw r5, 0(r3)`` is taken to
       leave the banks of the first pass unchanged. If the first pass formed
       its address from the flipped value, it read another bank (or none,
       after an address exception), and the bank of the replayed load is not
       kept.
     - high
     - The scalar read ports pass the decoder's corrected word on, so the
       first pass does read the right banks. The kept set no longer relies
       on that: after a scalar register error, as after a fetch error, all 16
       banks are kept.
     - ``formal_ldsp_dtcm_arb_prove`` and ``formal_ldsp_dtcm_arb_upsets``
       (requests outside the kept set are free),
       ``bounds_dtcm_replay_traffic``, ``replay_srf``
   * - DR-55
     - After a fetch error the first pass checked no overlap. The replayed
       load holds in E1 on an older committed store to its word, and the
       reservation refuses that store's drain until the window ends, so the
       load requests only after t + 7, outside the window.
     - high
     - The reservation no longer refuses anyone. It only ranks a core
       request inside the kept banks just below the repair, so every other
       requester, drains included, gives way only in a decision in which
       the replayed access asks for the bank. The load-store unit registers
       that the access in E1 holds for an older store or a full buffer
       (``ls_sb_wait_e1``), and while it does the count of the reservation
       stays at its first decision, so the access has the whole reservation
       after it asks. The proofs let the core wait for stores before it
       asks.
     - ``formal_ldsp_dtcm_arb_prove``, ``formal_ldsp_dtcm_arb_upsets``,
       ``dv/bind/ldsp_dtcm_sva.sv`` (drain denials), ``replay_fetch``
   * - DR-56
     - A vector load reads two words that were both correctable before the
       load. If both were repaired in one replay, one after the other, the
       second write would end at t + 8 and the load would read outside the
       window.
     - medium
     - None needed. The load reports only the first failing word in bank
       order, and one replay repairs only the word that its event names. The
       replayed bundle finds the other word and replays again, with a
       reservation of its own, so each replay adds at most 12 cycles and two
       flagged words in one access add at most 24. A third flagged word
       makes the bundle trap on its third replay.
     - ``replay_second_upset``, ``formal_ldsp_dtcm_arb_upsets``
   * - DR-57
     - The reservation was given as decision cycles, while the ports show
       grants, and the text left out the all-bank case of a scalar register
       error.
     - low
     - The interface specification gives the reservation in the cycles of
       the access, four cycles from six cycles after the detection, and both
       all-bank cases. The repair's first decision is t + 2 by design, and
       the DMA wait bound rests on that.
     - ``bounds_dtcm_replay_traffic``, ``dma_wait``
   * - DR-58
     - A write whose access phase waits for ``pready`` after reset was taken
       to load its decode flop in a wait cycle that is followed by another.
       The register would then be written early and again at the end of the
       access phase, so a write of INJ_ARM would arm a second injection that
       undoes the first, and CTRL.RUN would start the core a cycle early.
     - high
     - None needed. The decode flops are on the port reset, as the
       ``pready`` flop is, and ``pready`` is low in only one cycle after the
       release. A decode flop is therefore never high while ``pready`` is
       low, and each write acts once, at the edge that ends its access
       phase. The bound checker asserts this for every enable.
     - ``apb_release_writes``, ``dv/unit/apb``, ``dv/bind/ldsp_apb_sva.sv``
   * - DR-59
     - A read whose setup phase falls in the cycle in which ``rst_n`` falls,
       or in the next one, captures the core state from before reset, since
       the core clears two edges later, and returns it after reset.
     - medium
     - None needed. PRDATA and PSLVERR are on the port reset and are
       captured again in the access phase that waits for ``pready`` after
       reset, when the core has left reset.
     - ``apb_reset_reads``, ``defects_apb_in_reset``
   * - DR-60
     - The write data reaches the scrubber and injection units straight from
       ``pwdata``, a core port that arrives at 6.25 ns, while their unit
       runs timed it as an ordinary input at 5.5 ns.
     - high
     - The unit SDC gives ``apb_wdata`` the core port budget. The data goes
       through one or two gates into the registers, so it needs no flop of
       its own.
     - ``make unit-timing UNIT=ldsp_scrub`` and ``UNIT=ldsp_inject`` (the
       worst input-to-flop paths start at other ports)
   * - DR-61
     - When ``rst_n`` falls late in a completing write access, the enable
       falls through the clear pin of its flop and must reach the receiving
       unit, which is reset two edges later, before the next edge. No
       timing run covered that path.
     - medium
     - Open. The clear stays, because the specification has ``pready`` fall
       and the transfer change nothing from the fall of ``rst_n``.
       ``make unit-timing`` now times the path for the APB slave
       (``reset-output``), at -2.36 ns against the ordinary output budget,
       and -2.64 ns before the change. The receiving units have not been
       timed against that arrival.
     - ``dv/unit/apb`` (writes cut by reset in the access phase),
       ``defects_apb_in_reset``, the ``reset-output`` line of
       ``make unit-timing UNIT=ldsp_apb``
   * - DR-62
     - A master that holds the setup phase for two cycles would have its
       write decoded in the second and taken in both, without an access
       phase. The plan also newly relies on ``paddr`` and ``pwrite`` holding
       from the setup phase to the end of the access phase.
     - low
     - The interface specification now requires the APB protocol (one setup
       cycle, then the access phase, address, direction and data held until
       it ends), and the bound checker asserts it, wait states included.
     - ``dv/bind/ldsp_apb_sva.sv`` (``a_access_stable``) in every test that
       uses the APB BFM
   * - DR-70
     - Decode's squash copy is set and fetch's is not, with D holding a
       bundle and the buffer empty. Decode drops the bundle, but the aligner
       now takes it and steps its PC, head and counts, and may keep its
       word, where it used to hold. Only a split of the two voted triples
       gives this case.
     - low
     - The microarchitecture notes state that the equality of the two takes
       rests on equal squash copies, and what a split does. The D to R
       buffer checker compares the front end's take, less fetch's own
       redirect and squash copy, with decode's take, so a split fires it. No
       test flips two copies of one triple.
     - ``a_front_take_matches`` in ``dv/bind/ldsp_issue_sva.sv`` over the
       top-level groups, ``tmr_squash_copies``
   * - DR-71
     - A taken branch redirects in its first R cycle while D holds the
       fall-through bundle with a correctable word and the buffer is empty.
       The aligner's take is set, and without the redirect term fetch keeps
       the dropped word, so the target's own correctable word is not kept
       and its bundle replays twice. The wrong-path test stalled the branch
       and never reached this case.
     - medium
     - ``keep_new`` checks fetch's redirect and squash. The wrong-path test
       also runs without the stall, counts the cycles in which a redirect
       meets a taken bundle with a correctable word and fails when there
       are none. A copy without the term replays twice in 12 of its 24
       trials.
     - ``dv/unit/fetch`` (correctable word on a wrong path)
   * - DR-72
     - The plan listed three flops as the end of the redirect in decode. The
       buffer copies D whenever it is empty, so the redirect also reaches
       the buffer's valid bit and its parity.
     - low
     - The timing notes list all five flops.
     - ``make unit-timing UNIT=ldsp_decode``
   * - DR-73
     - The fetch loop count loads ``align_next``, which holds the aligner's
       take, in a resync cycle. The plan said that nothing else in the front
       end reads the take.
     - low
     - None needed. A resync needs a head or next-line mismatch, which
       clears the aligner's valid bit, so the take is 0 in both designs.
     - the equivalence run of the old and new decode and fetch pair, ``dv/unit/fetch``
   * - DR-74
     - The redirect gains about 160 flop enables in fetch. The plan's
       estimate of 1.5 ns for them was low, and the redirect's share of the
       program TCM address misses its 1.0 ns by about 0.2 ns before and
       after the change.
     - low
     - The timing notes give the measured figures (2.28 ns of slack to the
       worst flop, -0.22 ns to ``fe_line_f1``), and the known issues keep
       the address miss for the check after placement.
     - ``make unit-timing UNIT=ldsp_fetch``
   * - DR-75
     - Mutant rows on decode, fetch, the aligner and the loop control name
       their lines by number, and a line added above them would move them.
     - low
     - None needed. The mutant script applies a row at the matching line
       nearest its number, and every row of these files still finds its
       own line.
     - ``dv/scripts/mutants.sh`` (row lookup)

Plans reviewed and not built in full
------------------------------------

Two timing plans were reviewed and then built only in part or not at all,
because their findings asked for more change than the plans gave. DR-76 to
DR-79 came from the review of the plan that returns uncorrected data from
the register-file read ports, of which only the vector file and accumulator
part is built. DR-80 to DR-83 came from the review of the plan that lets
the load-store unit ask for its banks in R before its overlap check ends,
which is not built. The findings are kept here so that a later build starts
from them.

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 30 18

   * - ID
     - Failing case
     - Severity
     - Disposition
     - Covered by
   * - DR-76
     - An upset in the base register of a load sends the uncorrected address
       to a word that the program never addressed, which can hold an
       uncorrectable or a correctable error. Ranked first, that error would
       trap the bundle or repair and log the wrong word.
     - high
     - Already handled for every read: C ignores a bundle's data-read
       errors under a correctable operand error, and an operand error ranks
       above the address exception.
     - ``review_addr_reg_ce`` and ``replay_addr_reg``. ``rawread_load``
       reaches the uncorrected address only once the scalar file drops its
       correction.
   * - DR-77
     - An upset in the base or index of an access gives an uncorrected
       address that overlaps an older store or meets DMA traffic, so the
       access holds in E1 before C sees the error, and the correctable error
       costs more than 12 cycles.
     - high
     - The scalar file keeps its correction in the read path. Dropping it
       needs the load-store unit to stop holding and asking for banks for an
       access with a flagged base or index. Not built, listed in
       ``doc/known_issues.rst``. Vector and accumulator reads reach no
       address, hold or bank request.
     - not built
   * - DR-78
     - The replay keeps the banks of an uncorrected first pass, which can
       differ from the banks of the replayed access.
     - medium
     - Already handled: a scalar-file error makes the data TCM keep every
       bank for the replay.
     - not built (the scalar file still corrects its reads)
   * - DR-79
     - A second upset clears the correctable flag of a read between the
       read and C. With uncorrected data the bundle commits a wrong value,
       where a corrected read would only lose a log entry.
     - medium
     - The scalar and vector read flags travel inside the stage parity of
       issue, so the flip is caught. The accumulator flags in E3 and C of
       the MAC unit are outside parity, and this needs two upsets in one
       bundle's window, so it is listed as a weakness.
     - not built for the accumulator flags
   * - DR-80
     - A misaligned or out-of-range load asks in R, wins its banks, does not
       hold, and reads an aliased word in E1. Its data-read error then ranks
       above the address exception.
     - high
     - Register the exception into E1 and leave it out of the E1 request,
       the bank read enable and the late DMA and scrubber grants.
     - not built
   * - DR-81
     - The plan clears the replay reservation on the E1 read, a cycle late,
       so a younger access inside the kept banks takes the kept rank and a
       DMA beat is refused a 17th time.
     - medium
     - Mask the kept set in each decision with the same-cycle core grant and
       E1 request.
     - not built
   * - DR-82
     - A blocked load asks in R and outranks the non-urgent drain of the
       store it waits for, so its hold grows by a cycle, or by the length of
       an R stall until the drain turns urgent.
     - low
     - Block the request from a flop that holds the previous R cycle's exact
       block while the same bundle stays in R, or recount the affected tests.
     - not built
   * - DR-83
     - The plan changes the architecture rule that a held access asks for no
       banks, the interface specification of requests that meet and of the
       replay reservation, and the bank-word Murphi model, and lists none of
       them.
     - low
     - Change the three with the build, and rerun ``make model``.
     - not built
