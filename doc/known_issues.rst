Loughor-DSP known issues
========================

This list holds every target that is missed or not measured, every test that
fails, and every weakness found by a test, a proof, a probe or by reading.
Each line gives the reason. The tests named here stay in the suite.

Targets not met or not measured
-------------------------------

- Timing at 64 MHz is not closed. After floorplan, global placement and
  repair the worst setup slack at the slow corner is -38.29 ns and the total
  negative slack -251,079 ns over 21,603 endpoints (``make pnr-place-timing``,
  placement parasitics). The failing logic is one chain from the E1 operand
  forward through the address generator, the store-buffer overlap check, the
  data TCM bank grant and the E1 hold into issue, the taken-branch redirect,
  the program TCM arbiter and the AXI burst counters. The worst slack per
  unit and the proposed RTL fixes are in ``doc/timing.rst``. No RTL change
  for timing has been made yet. Clock tree synthesis, routing and hold repair
  have not been run, so ``make pnr`` does not pass.
- The upset campaign has not reached 10,000 runs. ``make campaign`` ran 594
  runs drawn in proportion to the bits of each array and 60 runs drawn evenly
  over the arrays, on the design before the last merge of the replay, scrubber
  and injection branches. None was silent, hung or trapped. Of the
  proportional runs 584 ended corrected, logged and identical to the model and
  10 had their upset overwritten before any read. The even runs gave 48 and
  12.
- The gate-level check that the synthesized netlist leaves reset with every
  control output known has not been run.
- ``make ci`` takes longer than the half hour it aims at. Lint, elaboration,
  the unit testbenches and the top-level tests alone took 12 minutes on a
  clean clone, and coverage, the proofs and the 30 mutants come on top. The
  step times are printed at the end of each run and given in the README. The
  top-level testbench's test process is about 18 MB of generated C++, because
  Verilator inlines every task call of the tests, so its C++ is compiled
  without optimization.
- 45 of the 505 cover-point bins of ``make coverage`` are never hit, so tests
  are missing for them. Most are meetings of a repair, an injection or a
  scrubber read with another requester on one bank of either TCM, drain
  poison, TREC overflow, a saturated error counter, interrupt lines 1 and 3
  to 7, and some forwarding cases during an E1 hold. The coverage report lists
  every line with a missed point.
- The MAC unit testbench is not rebuilt for ``make coverage``, because its
  instrumented build takes longer than CI allows. The top-level tests reach
  99 to 100 % of the MAC files' lines and branches.

Failing tests
-------------

These fail and are listed in ``dv/tests/known_fail.list``:

- ``stress_mem_s2`` and ``stress_mem_s3``. A correctable upset injected into
  one accumulator lane is followed by CMULR or CMULI on that accumulator. The
  reference model counts both as accumulator reads, so it expects a replay and
  an ACC event. The design writes only the lanes of the operation without
  reading the accumulator, so it logs nothing and the flipped lane is
  overwritten or found by a later read. The end state matches. The operation
  table of the instruction set gives CMULR and CMULI no accumulator operand,
  so the model's rule is the one in question. The specification does not say
  which lanes CMACR, CMSUR, CMACI and CMSUI check.

- ``scrub_meet_drain_dma``. A byte store is drained and a partial DMA write
  lands on the same word after a correctable flip. The word ends with every
  written byte and clean check bits, but no event is logged, because a
  read-modify-write of the drain or of a partial DMA write corrects a
  correctable word without reporting it.
- ``formal_ldsp_ptcm_arb_upsets`` (``make formal``). With upsets the DMA wait
  on a program TCM bank is not bounded by 16 cycles. The proof finds a DMA
  read beat that waits behind two replays nine cycles apart, each keeping DMA
  off the banks until its replay fetch, two repairs and two injections.
  Without upsets the bound is proved. The data TCM has the rule that a beat
  which has waited eight cycles ranks above injections and the internal
  repair clients, and its proof with upsets passes to depth 22. The program
  TCM arbiter does not have that rule yet.

Weaknesses found
----------------

- A partial DMA write that poisons both words of one beat reports one event,
  because the write side of the AXI slave has one error slot. Both words are
  poisoned. A read beat reports both words. Found by reading the DMA response
  path.
- Of the committed control words, two failing words are reported and
  corrected per cycle. A third waits a cycle, and if a commit overwrites it
  in that cycle its upset is never counted. Found by reading the design.
- The fetch unit keeps one corrected program word. If a younger bundle finds
  another correctable word before the older bundle replays, the older one
  replays twice, which the replay limit still allows.
- ``cm_replay`` reaches the program TCM address and enables in its own cycle.
  That path is part of the failing timing above.
- A PIPE injection into an SB or LS slot register fires as soon as its stage
  holds a bundle, also when that bundle has no operation in the slot. The
  parity checks of those two slots are qualified by the slot's own valid
  bit, so such a flip reaches no check, changes nothing and logs nothing.
  ``upset_parity`` behaves the same way.
- A reset edge inside the setup window of an SRAM macro, in the cycle in which
  a read-modify-write writes, can leave that word undefined. Outside that
  window the write is abandoned and the word keeps its old value, as the
  interface specification states.
- The commit checker fails a bundle that commits while an enabled interrupt
  has been pending for more than six cycles. A replay holds interrupts for up
  to eight cycles, so ``ctrl_replay_hold`` raises its interrupt three cycles
  after the replay, and ``replay_irq`` accepts the replayed bundle ahead of a
  pending interrupt.
- The reference model does not predict the log after a fatal halt. It does
  not see drain-time poison, DMA reads or store-buffer corrections on its
  own either, so the tests that make these events tell the model of each one,
  and the other tests check those log fields themselves.
- The replay and injection tests place store-buffer injections while a run of
  vector stores keeps all eight entries full, because which entry holds which
  store is not visible at the ports.
- ``make synth`` shows two pieces of area that buy nothing: the E3 load
  correction in ``ldsp_lsu_align`` runs 16 full SECDED decoders where at most
  9 words are used, and the R-stage vector forward in ``ldsp_issue`` has a
  fourth source that only commit needs. They are not changed yet.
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
- Yosys crashed once (a thread stack overflow) and once spun for minutes in
  ``opt_clean`` on the flattened core during ``make elab``. ``make elab`` no
  longer runs ``opt_clean`` and raises the stack limit. The cause inside
  Yosys was not found.
