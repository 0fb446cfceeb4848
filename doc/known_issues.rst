Loughor-DSP known issues
========================

This list holds every target that is missed or not measured, every test that
fails, and every weakness found by a test, a proof, a probe or by reading.
Each line gives the reason. The tests named here stay in the suite.

Targets not met or not measured
-------------------------------

- Timing at 64 MHz is not closed after two rounds of RTL changes. After the
  first round (address generation and bank set in R, the early redirect,
  target PCs from D, the AXI beat queues) the worst setup slack after
  floorplan, global placement and repair is -26.68 ns at the slow corner
  with placement parasitics, down from -38.29 ns, and the total negative
  slack -293,991 ns over 22,478 endpoints (``make pnr-place-timing``). The
  worst path runs from the store-buffer head pointer through the decode of
  the head's address, the data TCM arbiter and ``ls_hold_e1`` into issue,
  the D take and the aligner's loop count. Every unit still has failing
  endpoints, from -26.68 ns in fetch to -9.64 ns in commit, and the reset
  tree fails recovery by up to 1.27 ns. The second round (registered
  even-bank rows, the pointer copy) was timed by unit synthesis only, not
  placed. ``doc/timing.rst`` gives the paths and the changes for a next
  round. Clock tree synthesis, routing and hold repair have not been run,
  so ``make pnr`` does not pass.
- The 10,000 runs of the upset campaign (``make campaign``, seeds 1 to
  10,000) ran on the RTL from before the reset fixes of the data TCM and the
  AXI responses and the cut of the E3 load decoders to nine words. They have
  not been repeated on the current RTL.
- ``make ci`` met the half hour it aims at on a clean clone (1,502 s), but
  with little margin: the top-level tests took 1,079 s beside 1,006 s of
  mutants, and the longest mutant row (29) 733 s. A core token stands for one
  core, but a unit testbench build runs two compiler processes and a mutant
  copy of the top-level testbench four, so the machine is oversubscribed
  while they build.
  The top-level testbench's test process is about 18 MB of generated C++,
  because Verilator inlines every task call of the tests, so its C++ is
  compiled without optimization and its one file is the longest part of
  every full build of that testbench.
- The second entry of the repair sequencer is a missed line at top level, and
  no top-level test can reach it. Replays are at least nine cycles apart,
  because the replayed bundle is the next to commit, nine cycles after its
  replay decision (``ctrl_replay_srf`` checks this). The repair of the head is granted
  within three cycles, because only a held bank, or on the program TCM the
  replay's own fetch, ranks above it. A second word therefore never waits
  there (``dv/unit/ctrl`` drives it with long grant delays).
- The MAC unit testbench is not rebuilt for ``make coverage``, because its
  instrumented build takes longer than CI allows. The top-level tests reach
  99 to 100 % of the MAC files' lines and branches.

Failing tests
-------------

Tests that fail are listed here and in ``dv/tests/known_fail.list``.

No test fails at present.

Weaknesses found
----------------

- The netlist test of ``make gate-sim`` runs the kernel tests only. Its
  harness (``dv/gate``) reaches the core through its ports, so it loads both
  TCMs and reads the data TCM back over AXI, compares no register file, runs
  the model after the core halts instead of bundle by bundle, and has no
  bound checkers. The other top-level tests check register files or the
  commit trace, plant upsets or read internal signals by name, and the
  flattened netlist has none of these.
- The fetch unit keeps one corrected program word. If a younger bundle finds
  another correctable word before the older bundle replays, the older one
  replays twice, which the replay limit still allows.
- ``cm_replay`` reaches the program TCM address and enables in its own cycle.
  That path is part of the failing timing above.
- The testbench's ``upset_parity`` flips an SB or LS parity register as soon
  as its stage holds a bundle, also when that bundle has no operation in the
  slot. The checks of those two slots are qualified by the slot's own valid
  bit, so such a flip reaches no check and logs nothing. A PIPE injection
  waits for an operation in the slot.
- The campaign draws the store buffer in proportion to its bits. At a
  random cycle most of those bits belong to empty entries or to data words
  past an entry's count, so nearly every STBUF run ends overwritten and the
  campaign exercises the correction of a drained entry only in a few runs.
- The campaign flips no stage valid flag, because these flags sit outside
  the registers that parity covers. The top bit of the D to R register, its
  valid flag, is left out for the same reason.
- A campaign upset of a program word waits while its line sits in the fetch
  buffer or is being captured into it, so that no fetched copy of the old
  word is left ahead of D when the model is told of the flip. Upsets of the
  buffer itself are drawn as FBUF.
- For an upset while the core runs, the campaign tells the model of the flip
  once the bundles past the array's read point have committed. The read
  points are those of the microarchitecture notes (R for the register files,
  E2 for the accumulators, the end of E1 for the data TCM). A design that
  read a word at another point would show as a log or silent run, not as a
  pass.
- A reset edge inside the setup window of an SRAM macro, in the cycle in which
  a read-modify-write writes, can leave that word undefined. Outside that
  window the write is abandoned and the word keeps its old value, as the
  interface specification states.
- The commit checker fails a bundle that commits while an enabled interrupt
  has been pending for more than six cycles. A replay holds interrupts for up
  to nine cycles, so ``ctrl_replay_hold`` raises its interrupt three cycles
  after the replay, and ``replay_irq`` accepts the replayed bundle ahead of a
  pending interrupt.
- The reference model does not predict the log after a fatal halt. It does
  not see drain-time poison, DMA reads or store-buffer corrections on its
  own either, so the tests that make these events tell the model of each one,
  and the other tests check those log fields themselves.
- The replay and injection tests place store-buffer injections while a run of
  vector stores keeps all eight entries full, because which entry holds which
  store is not visible at the ports.
- The three copies of each store-buffer flag survive synthesis only through
  the ``keep`` attributes of ``ldsp_tmr_reg``. ``dv/unit/tmr`` checks this on
  the generic netlist in CI, and ``make tmr-netlist`` checks it on the SG13G2
  netlist of ``make synth`` outside CI, because that check needs the PDK cell
  models.
- Two mutants are waived, each with its reason in
  ``dv/mutants/mutants.tsv``: a reset value that the first issued bundle
  overwrites before anything reads it, and a parity flag that is only wrong
  in the cycle after reset when no bundle is in C.
- The issue-stage scoreboard covers the scalar and vector registers. The
  accumulators never stall, so their producers are tracked by the MAC itself,
  by tag and accumulator index at each of its stages, instead of by a
  scoreboard entry.
- ``vec_readout`` runs for 390 to 560 s of wall time in the top-level
  testbench built without C++ optimization, and its instrumented run took
  399 s of processor time. The suite gives each test 900 s. At a load of 25
  to 40 it still ran past that limit, as did ``scrub_dma_write``, although
  both pass when run alone.
- Yosys crashed once (a thread stack overflow) and once spun for minutes in
  ``opt_clean`` on the flattened core during ``make elab``. ``make elab`` no
  longer runs ``opt_clean`` and raises the stack limit. The cause inside
  Yosys was not found.
