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

Targets not met or not measured
-------------------------------

- The upset campaign (10,000 single-bit upsets, 99.5 % corrected and logged,
  every other one trapped) has not been run. Directed upset tests exist for
  the scalar file, fetched words, control registers, loop counts, parity
  registers and the store buffer.
- Timing at 64 MHz is not closed. After global placement and repair the
  worst setup slack at the slow corner is -38.29 ns and the total negative
  slack -251,079 ns (``make pnr-place-timing``). The failing logic is one
  chain from the E1 operand forward through the address generator,
  store-buffer overlap, bank grant and E1 hold into issue, the taken-branch
  redirect, the program TCM arbiter and the AXI burst counters.
  ``doc/timing.rst`` gives the path and the proposed RTL fixes. Clock tree
  synthesis and routing have not been run.
  registers and the store buffer, and ``replay_random_s1`` to ``s3`` place
  one correctable flip in a random program per run, 30 runs in all.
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

- ``replay_dma``. A DMA read beat whose two data words both hold one flipped
  bit returns both corrected and both are rewritten clean, but ERRCNT of the
  data TCM rises by one instead of two.

These proof tasks of ``make formal`` find counterexamples and are listed
there too (see the weaknesses below):

- ``formal_ldsp_dtcm_arb_upsets`` and ``formal_ldsp_ptcm_arb_upsets``, the
  DMA wait bound of each TCM arbiter with repairs, injections and replays.

- ``inject_srf``, ``inject_vrf``, ``inject_acc``, ``inject_dtcm``,
  ``inject_ptcm``, ``inject_fbuf``, ``inject_arm``, ``scrub_meet_repair``,
  ``dma_wait_inject`` and the ``campaign_s`` seeds whose upset the program
  reads. They expect correctable errors to replay in the reference model and
  in the commit checker, which is not the case yet. With a model that
  replays they pass.
- ``scrub_meet_drain_dma``. A one-bit flip placed in a data word after a
  byte store's check read and before its drain, with a partial DMA write to
  the same word, ends corrected but with no event in ERRCNT or ELOG, in all
  39 trials and also without the scrubber. The drain's or the DMA write's
  read-modify-write corrects the word without logging it.

Weaknesses found
----------------

- A continuous stream of partial DMA writes to one program TCM bank holds off
  redirect fetches for as long as it lasts, because a read-modify-write that
  holds the bank ranks above every fetch. Found by reading the arbiter.
- The data TCM reports drain poison in two event slots per cycle, but error
  control still takes one. The top level passes the first active slot, so
  when one drain poisons two words the second event is missing from ERRCNT
  and ELOG (both words are still written with the poison code). This ends
  when error control takes both slots.
- A DMA beat whose two words are both poisoned by a partial write reports
  one event, because the AXI slave has one error slot and error control
  takes one. The data TCM already returns both syndromes. Found by reading
  the DMA response path.
- A correctable upset in two control words in the same cycle is corrected in
  both but logged once.
- Yosys flattens the ``ldsp_tmr_reg`` wrapper, so the three copies of each
  store-buffer flag survive synthesis only through the ``keep`` attributes on
  the registers and their processes. ``dv/unit/tmr`` checks this on the
  generic netlist. The same check on the SG13G2 netlist has not been run.
- Two of the 28 mutants are waived, each with its reason in
- The three copies of each store-buffer flag survive synthesis only through
  the ``keep`` attributes on the registers and their processes of
  ``ldsp_tmr_reg``. ``dv/unit/tmr`` checks this on the generic netlist in CI,
  and ``make tmr-netlist`` checks it on the SG13G2 netlist of ``make synth``
  outside CI, because that check needs the PDK cell models.
- Two of the 29 mutants are waived, each with its reason in
  ``dv/mutants/mutants.tsv``: a reset value that the first issued bundle
  overwrites before anything reads it, and a parity flag that is only wrong in
  the cycle after reset when no bundle is in C.
- The issue-stage scoreboard covers the scalar and vector registers. The
  accumulators never stall, so their producers are tracked by the MAC itself,
  by tag and accumulator index at each of its stages, instead of by a
  scoreboard entry.
- Yosys crashed once (a thread stack overflow) and once spun for minutes in
  ``opt_clean`` on the flattened core during ``make elab``, on the same
  design that passed several other runs. ``make elab`` no longer runs
  ``opt_clean`` and raises the stack limit. The cause inside Yosys was not
  found.
- With upsets the DMA wait on a data TCM bank is not bounded by 16 cycles.
  The ``upsets`` task of ``formal/ldsp_dtcm_arb.sby`` (``make formal``) finds
  a DMA read beat on banks 0 and 1 that waits 16 cycles while the two banks
  are held in turn by injections, replay repairs and scrubber fixes, each
  kind at least 8 cycles after its last request. An earlier trace of the same
  arbiter used the rewrite of a word that a DMA read found correctable as
  well. The design review's rule that a beat
  which has waited 8 cycles ranks above the injection and the two internal
  repair clients is not in the arbiter. Without upsets the bound is proved.
- With upsets the DMA wait on a program TCM bank is not bounded by 16 cycles
  either. The ``upsets`` task of ``formal/ldsp_ptcm_arb.sby`` finds a DMA
  read beat that waits 16 cycles behind two replays 9 cycles apart, each
  with its replay fetch and repair, and two injections. Without upsets the
  bound is proved.
- ``make ci`` takes longer than the half hour it aims at. See the step times
  in the README.
- 45 of the 505 cover-point bins of ``make coverage`` are never hit, so tests
  are missing for them: on the data TCM the repair, injection and
  scrubber-fix grants and most meetings of a repair, an injection or a
  scrubber read with another requester on one bank, on the program TCM the
  injection grant and the meetings of injections, repairs and scrub reads
  with fetch, DMA or a hold, drain poison, TREC overflow, a saturated error
  counter, interrupt lines 1 and 3 to 7, the VM NOP syllable, a scalar
  forward into the LS index operand from a load, pointer or VA result, and a
  vector forward from the MAC read-out during an E1 hold. The report lists every line with a
  missed point (146 lines).
- The MAC unit testbench is not rebuilt for ``make coverage``, because its
  instrumented build takes longer than CI allows.
- A PIPE injection into an SB or LS slot register fires as soon as its stage
  holds a bundle, also when that bundle has no operation in the slot. The
  parity checks of those two slots are qualified by the slot's own valid bit,
  so such a flip reaches no check, changes nothing and logs nothing. The VM
  and VA checks include the valid bit and catch it. Found by reading the
  checks while building the injection.
- The reference model does not predict the log after a fatal halt. It does
  not see drain-time poison, DMA reads or store-buffer corrections on its
  own either, so the replay tests that make these events tell the model of
  each one, and the other tests check those log fields themselves.
- The replay tests place store-buffer injections into an entry while a run
  of vector stores keeps all eight entries full, because which entry holds
  which store is not visible at the ports. A design that left the entry
  empty at that moment would show as a missing log event.
- The testbench has no backdoor into the fetch buffer or the store buffer,
  so the upset campaign reaches them through the APB injection. A flip there
  that lands in a word already decoded or in an empty entry changes nothing
  and is counted as overwritten.
- The campaign flips register files and TCM words while the core is halted
  for a moment by CTRL.HALT, so an upset never lands on a read in flight.
  Those cases are covered only by the directed injection tests.
- The reference model does not predict the log after a fatal halt, after a
  drain-time poison or for DMA events. The tests that make these events
  check the log fields themselves.
