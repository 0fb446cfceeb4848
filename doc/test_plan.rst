Loughor-DSP test plan
=====================

The core is verified against one reference model, an instruction-set model
in SystemVerilog (``dv/model/ldsp_iss.sv``) written from the instruction set
and interface specifications. A checker bound to the commit stage compares
every bundle that leaves C (PC, successor, register, accumulator and store
writes, trap, cause and error log) with the model. Test programs are built
by assembler tasks in the testbench (``dv/tb/ldsp_asm.svh``), so no toolchain
is needed. Bus-functional models drive AXI, APB, the interrupt lines and the
halt and run lines, and upset tasks flip bits in flops and in the SRAM model
arrays. Expected kernel outputs come from NumPy, never from the design.

Every test runs on fixed seeds, with assertions on and from a random initial
state of the flops and SRAM models. A test that cannot run counts as failed.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Exists now
   * - Reference model and its self-test
     - written (``dv/model/ldsp_iss.sv``, ``ldsp_iss_selftest.sv``)
   * - Assembler tasks
     - written (``dv/tb/ldsp_asm.svh``)
   * - Top-level testbench, commit checker, BFMs
     - not written yet
   * - Top-level directed tests
     - not written yet
   * - Random programs
     - not written yet
   * - Unit testbenches
     - a folder for the vector MAC exists, with no test yet
   * - Kernel tests against NumPy
     - not written yet
   * - Target measurements
     - not written yet
   * - Upset campaign
     - not written yet (needs replay and injection)
   * - Murphi models
     - ``model/ldsp_bankword.m`` and ``model/ldsp_pipeline.m``, run by
       ``make model`` outside CI

Top-level directed tests
------------------------

Each area of the instruction set gets a directed program whose results the
model predicts.

* Bundle format: lengths 1 to 4, every slot order, a bundle crossing a line,
  and every legality rule violated once (each must trap ILLEGAL with nothing
  written).
* Scalar and branch slot: every operation with edge values (shifts of 0 and
  31, signed and unsigned limits, MUL of -2^31), every branch taken and not
  taken at offsets that wrap the 32 KiB space, CALL, JR and CALLR links.
* Interlocks: every producer and consumer pair of the stall table at
  distances 1 to 4, checking results and the cycle count against the table.
* Loops: body of one bundle, two loops ending on one bundle, a taken branch
  and a loop setup in a loop's last bundle, a bundle straddling LE, count 0,
  1 and 2, MTC to LS, LE and LC, and an interrupt taken inside a loop with
  RFT back into it.
* Load-store: every access size at every alignment, the address exception
  for each rule, all three addressing modes, circular update crossing both
  buffer ends with positive and negative steps, bit-reversed update for
  widths 0 to 8, and stores with post-modify.
* Vector MAC: real and complex operations with and without broadcast and
  conjugate, accumulations that saturate at both ends of the 40-bit range,
  and read-out at shifts 0, 1, 15, 16 and 39 with values exactly halfway.
* Vector ALU: every operation, saturation at both ends, shuffle with
  indices above 15, and each scalar result.
* Control registers, traps and interrupts: every control register through
  MTC and MFC, each cause, each interrupt line with several pending, the
  fatal halt, halt and run from APB and from the pins.
* Reset: reset in mid-traffic on AXI, APB and a running program, then an AXI
  and an APB access in the first cycle after reset.
* Registers: every APB register for reset value, access type and PSLVERR,
  including the offsets of features not built yet.

Random programs
---------------

A generator in the testbench draws legal bundles from weighted templates
(loops, loads and stores near each other's addresses, MAC chains), runs them
on fixed seeds and compares each bundle with the model. A second mode runs
them under random AXI traffic to the same data TCM region and random
interrupts, so E1 holds, drain promotion and forwarding across holds are
exercised. Not written yet.

Unit testbenches
----------------

Only the hardest units get their own testbench.

* Fetch: redirects to every syllable offset, loop shapes of one to four
  bundles over one to three lines, branches into and out of loop-end lines,
  squashes at every cycle, and a fetch buffer miss. Checks the bundle stream
  and the three loop counts against a small model. Not written yet.
* Load-store and data TCM: random accesses with random DMA and drain
  traffic, checking every read against a shadow memory and the arbiter order
  cycle by cycle. Not written yet.
* Vector MAC: every operation on random and edge lanes against a reference
  function, and one-cycle E1 holds at every offset of a MAC chain. The folder
  exists and holds no test yet.
* SECDED codec: every single flip and every double flip for K = 32, 40 and
  64, the worked values of the specification, and poison plus every single
  flip reading uncorrectable. Not written yet.
* AXI port: every burst type, size and strobe pattern, DECERR and SLVERR,
  and backpressure on every channel. Not written yet.

Kernels against NumPy
---------------------

A 32-tap complex FIR over 512 samples, a radix-4 FFT and dot products run
from the data TCM, and the results are compared with NumPy using the
specified saturation and convergent rounding. Not written yet.

Target measurements
-------------------

Each measurement reports its number and fails when it misses the
specification's limit.

* MAC-slot use in the steady state of the FIR, from MACBUSY and CYCLES,
  against 85 %.
* Cost of one correctable error on each kind of read (each array, a fetched
  word in a line-crossing bundle, under DMA traffic to the same TCM), against
  12 cycles. It needs replay. Until then correctable errors trap.
* DMA wait and throughput under continuous unaligned vector loads and stores:
  the longest wait of any beat for its bank against 16 cycles, and the
  sustained rate against 128 MB/s.

Not written yet.

Upset campaign
--------------

10,000 single-bit upsets at random times and places (register files,
accumulators, both TCMs, the store buffer and the parity-protected pipeline
registers) during kernel runs. Each run ends with a store sweep of every
register and a scrubber pass, and counts as passed when its final state and
error log match the model. At least 99.5 % must pass with the correction
logged, and every other run must trap. A silent difference fails the
campaign. Runs in which the upset was overwritten before any read are
reported separately. Not written yet, and it needs replay, the scrubber and
injection.

The store-buffer flags are triplicated in ``ldsp_tmr_reg``. A netlist check
injects into each copy of the synthesized netlist and confirms that the vote
masks it, which shows that synthesis kept all three copies. Not written yet.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Test
   * - A correctable error in the last bundle of an inner loop on its final
       iteration
     - Inject into an operand of the loop-end bundle when LC0 = 1 with an
       outer loop active. The loop counts and successor after the replay (or,
       in the present design, after the trap and RFT) must match the model.
       Not written yet.
   * - A sub-word store straddling two banks whose read-modify-write finds
       one word uncorrectable
     - An SH at an address whose two bytes lie in two words, one of them
       made uncorrectable after the store's E1 check read. One word is written
       with poison, the other normally, ERRIRQ is set and the log names the
       poisoned word. Not written yet.
   * - A second upset during a replay
     - Flip a second bit in the same word between the first detection and
       the repair read. The bundle must trap with cause ECC and the hold on
       interrupts must end. Needs replay.
   * - The scrubber, a DMA write and a draining store on one bank word in the
       same cycle
     - Align the three requests on one word and check the final value
       against the arbiter order. Needs the scrubber.
   * - An interrupt arriving while a bundle replays
     - Raise an enabled interrupt in the cycle after detection. It must be
       taken only after the replayed bundle commits. Needs replay.

Review cases
------------

Each finding of the design review has a directed test. The six cases found
after the first review are:

* Loop counts and PC protection: flip a bit of the aligner's, fetch's and
  R's loop count and of the fetch PC while a loop runs. Each must cause a
  refetch logged as CTRL with source CHECK and the loop must finish with the
  right count. Not written yet.
* Secondary errors: a correctable flip in a load's base register with the
  word at the wrong address made uncorrectable, and a correctable flip in
  syllable 0 with an uncorrectable later word. The correctable error must be
  handled and the other not logged. Not written yet.
* Triplicated flags: the netlist injection check above. Not written yet.
* Branch into the loop-end line: a branch from inside a loop to a bundle
  in the loop-end line past the end bundle, with bundles of one to four
  syllables. Fetch must not hang and the loop must not repeat. Not written
  yet.
* Replay against a program TCM repair: a correctable error in a fetched
  word with a DMA partial write to the same bank, measuring the replay cost.
  Needs replay.
* Trap record: an uncorrectable trap followed by a correctable DMA read
  before software reads TREC. TREC must still hold the trap. Not written yet.

Model runs
----------

``make model`` builds and runs the two Murphi models with rumur. The bank
word model checks every combination of core load, store check read, drain,
DMA, scrubber, repair, upsets and poison on one data word and one program
word. The pipeline model checks commit atomicity, the replay bound and loop
counts after squashes and redirects. Their findings are listed with the
design and each counterexample has a directed test below.

Cover points
------------

* Bundle length by slot set, and each slot order.
* Each opcode of each slot, and each LS mode with each access size.
* Each producer and consumer pair at distances 1 to 3.
* Each E1 hold reason, and a hold while an operand is forwarded from each
  stage.
* Each forward source at each consuming point (E1 operand, E2 accumulator
  read, E3 accumulate).
* Loop-back at each level, both levels ending on one bundle, a taken branch
  in the last bundle, count 0, a squash while a loop-end bundle is in flight.
* Each trap cause, each interrupt line, the fatal halt, halt by pin and by
  register.
* Each bank arbiter requester winning, and each pair of requesters on one
  bank in one cycle.
* Store buffer full, drain promoted by a full buffer and by age.
* Each AXI burst type and size, a partial strobe on each word, DECERR and
  SLVERR on reads and writes.
* Poison written by a drain and by a DMA write, ELOG overflow, TREC
  overflow, and an error counter saturating.
