Loughor-DSP known issues
========================

This list holds every feature of the specification that is not built yet,
every target that is missed or not measured, every test that fails, and every
weakness found by a test, a probe or by reading. Each line gives the reason.
The tests named here stay in the suite.

Features not built
------------------

- The background scrubber for both TCMs. Its APB registers (0x0a0 and 0x0a4)
  answer PSLVERR and the bank arbiters have its request port tied off. The
  program TCM serves scrub reads and fixes correctable words they find, which
  ``dv/unit/fetch`` drives directly.
- The error-injection registers (0x0c0 to 0x0d0, PSLVERR) and the parity
  injection control. The testbench flips bits by hierarchical access instead.
- The ``formal`` and ``coverage`` make targets. No SymbiYosys proof of commit
  atomicity, replay progress or the bank-arbiter bound exists yet, and line,
  branch and cover-point coverage is not collected.

Targets not met or not measured
-------------------------------

- The upset campaign (10,000 single-bit upsets, 99.5 % corrected and logged,
  every other one trapped) has not been run. Directed upset tests exist for
  the scalar file, fetched words, control registers, loop counts, parity
  registers and the store buffer.
- Timing at 64 MHz is not closed. ``make synth`` maps the core to 275,222
  SG13G2 cells (4.0 mm2 of standard cells, SRAM macros excluded) and times it
  at the slow corner before placement. Its worst slack (-55 ns) is dominated
  by nets that no placement-aware buffering has repaired yet, so it is not a
  figure of the logic depth. ``make pnr`` does not exist yet.
- The gate-level check that the synthesized netlist leaves reset with every
  control output known has not been run.

Failing tests
-------------

These top-level tests fail and are listed in ``dv/tests/known_fail.list``:

- ``scalar_ecc_srf``, ``vec_ecc``, ``review_addr_reg_ce``,
  ``ctrl_replay_srf`` and ``ctrl_replay_hold``. The reference model still
  traps on a correctable error, so the commit checker reports the replay as
  a missing trap.
- ``scalar_ecc_fetch``, ``mem_ecc`` and ``review_stop_bit_ce``, for the same
  reason, and because the program and data TCM repairs are not granted, so
  the correctable word stays and its bundle traps after two replays.

Weaknesses found
----------------

- Yosys flattens the ``ldsp_tmr_reg`` wrapper, so the three copies of each
  store-buffer flag survive synthesis only through the ``keep`` attributes on
  the registers and their processes. ``dv/unit/tmr`` checks this on the
  generic netlist. The same check on the SG13G2 netlist has not been run.
- Two of the 32 mutants are waived, each with its reason in
  ``dv/mutants/mutants.tsv``: a reset value that the first issued bundle
  overwrites before anything reads it, and a parity flag that is only wrong in
  the cycle after reset when no bundle is in C.
- Mutant 06 names ``vec_ecc`` and ``vec_valu``. ``vec_ecc`` is a listed
  failure, so the mutant run skips it and the row rests on ``vec_valu`` alone.
- Verilator groups its generated C++ into one file per build job, so a
  mutant that changes one function recompiles that whole group and the
  object cache serves only part of each mutant build. On a machine loaded
  four times over, the first three top-level mutant builds ran past the
  900 s limit and failed. The top-level rows were therefore not run again in
  this landing.
- The issue-stage scoreboard covers the scalar and vector registers. The
  accumulators never stall, so their producers are tracked by the MAC itself,
  by tag and accumulator index at each of its stages, instead of by a
  scoreboard entry.
- Yosys crashed once (a thread stack overflow) and once spun for minutes in
  ``opt_clean`` on the flattened core during ``make elab``, on the same
  design that passed several other runs. ``make elab`` no longer runs
  ``opt_clean`` and raises the stack limit. The cause inside Yosys was not
  found.
- ``make ci`` takes longer than the ten minutes it aims at, mostly in the
  mutant builds of the MAC unit testbench and of the top-level testbench.
- A PIPE injection into an SB or LS slot register fires as soon as its stage
  holds a bundle, also when that bundle has no operation in the slot. The
  parity checks of those two slots are qualified by the slot's own valid bit,
  so such a flip reaches no check, changes nothing and logs nothing. The VM
  and VA checks include the valid bit and catch it. Found by reading the
  checks while building the injection.
- The reference model does not predict the log after a fatal halt, after a
  drain-time poison or for DMA events. The tests that make these events
  check the log fields themselves.
