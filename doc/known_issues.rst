Loughor-DSP known issues
========================

This list holds every target that is missed or not measured, every test that
fails, and every weakness found by a test, a proof, a probe or by reading.
Each line gives the reason. The tests named here stay in the suite.

Targets not met or not measured
-------------------------------

- Timing at 64 MHz is not closed. The control paths now leave flops: the
  data TCM decides its grants a cycle ahead and the E1 hold is a set of
  voted registered copies, the store-buffer head is registered, a buffer
  between D and R keeps the issue decision away from the front end, and the
  squash, restart PC and replay request leave C from flops. In
  ``make unit-timing`` every flop-to-flop path of the twenty units meets
  the period, but fourteen units still miss their budgets on paths that
  cross them in one cycle (``doc/timing.rst``). The late load-store path
  takes 6.3 ns of its 3 ns share in the load-store unit (-3.64 ns), where
  the address adder, the end word and the store-buffer overlap compare run
  in series, and the data TCM misses its share by 1.06 ns. A rework of the
  adder, end word and compares with the same cycle behaviour (bank set from
  a six-bit low sum, each overlap bound in one carry-save sum) was shown
  equivalent and timed at -3.59 ns, so the share can only be met if R asks
  for its banks before the overlap check ends, which changes when a blocked
  access asks. That change is not built. The E1 request
  reaches the core decision ``dt_core_win_r`` 0.88 ns after its late budget
  and ``dma_lost_q`` through 69 cells (-2.06 ns), because the decision for
  the next cycle waits for the grants of this cycle. The program TCM fetch
  grant (-4.31 ns) is a decision that leaves its unit in the cycle of its
  inputs. The count of failing control words past the two report slots
  now leaves commit from a flop, but the slots themselves
  (``cm_rev_valid``, -2.63 ns) are still picked in C from the decode of
  every control word and go to error control in that cycle. In decode the
  taken decision now ends at flops, because the front end stops on
  decode's registered full flag instead of its take, and decode misses only
  on the parity injection ``ij_index`` to ``dec_par_r`` (-2.20 ns). Fetch
  misses on ``cm_fetch_en`` to ``fe_redirect_f1`` (-1.58 ns) and its 1.0 ns
  share of the taken decision, ``sc_redirect_r`` to ``fe_line_f1``
  (-0.22 ns). These figures have no wires. The whole core, placed on
  revision 8ae971e, shows -20.52 ns of worst setup slack and 21,258 failing
  endpoints after global placement (``make pnr-place-timing``). Its worst
  path is the late DMA arrival: the AXI read queue selects the beat address
  through a mux, and the data TCM's row compares, late grant and bank
  operations run before the decision for the next cycle. On revision
  90a10de (-20.16 ns) the worst path ran from the register indices of
  decode through the scalar file read, which alone ended 7 ns past its
  split.
- The scalar register file still corrects in its read path, and its
  decoder (syndrome, column match and data XOR) lies on the late load-store
  path above. The vector file and the accumulators return raw data. A raw
  scalar base or index would send the first pass of a flagged load or store
  to another address, where it can hold in E1 for an older store or wait for
  a bank, and that wait would add to the 12 cycles that a correctable error
  may cost. Raw scalar reads need the load-store unit to drop the hold and
  bank request of an access whose base or index read was flagged, which is
  not built (DR-77 of ``doc/design_review.rst``).
- The reset assertion through the clear pins to the SRAM macro inputs has
  been timed only on one data TCM bank (``make unit-timing UNIT=ldsp_dbank``),
  with 7.76 ns of setup slack and -0.12 ns of hold slack before any hold
  repair, against the 0.1 ns minimum input delay of ``rst_n``. The other
  units, the core and the sign-off lines have not been run, and neither has
  ``make gate-sim`` on a netlist with the reset synchronizer.
- ``make pnr`` lays the core out unit by unit. Six of its twenty runs have
  been made to the end (``make pnr-report``). ``ldsp_axi``, ``ldsp_apb``,
  ``ldsp_sync``, ``ldsp_repair`` and ``ldsp_scrub`` meet every figure, and
  the ``ldsp_axi`` run was timed with 6.0 ns on the AXI ports, 0.25 ns less
  than the core port budget. ``ldsp_inject`` is routed with no violation but
  misses setup by 2.16 ns at the slow corner and 1.34 ns at the fast corner,
  at ``ij_par_fire`` and ``ij_done``, on the path from the slot valid of C
  that ``make unit-timing`` gives at -1.92 ns. ``ldsp_errctl`` meets its
  unit budgets but was stopped after 41 minutes in detailed routing with
  1,463 router violations left, at 56 % utilization after its hold repair.
  The runs of these five small units were made on revision 90a10de, before
  the APB and D take changes. The other thirteen runs have not been made.
- When ``rst_n`` falls in the access phase of an APB write, the port reset
  clears the write enables, the control pulses and BOOT of ``ldsp_apb`` at
  once, and they leave the unit at up to 7.03 ns, 2.33 ns after the ordinary
  output budget (the ``reset-output`` line of
  ``make unit-timing UNIT=ldsp_apb``). The units that take them are reset two
  edges later, so they must see the fall before the next edge. They have not
  been timed against that arrival, and the layout sign-off does not time
  paths through clear pins (DR-61).
- The commit enable still passes through the SECDED decode of the control
  registers in C (their uncorrectable flag and the corrected PC and
  interrupt-enable words). Every other check reaches C as a registered flag
  or a parity check of C's own registers.
- The kernel test of ``make gate-sim`` on the netlist was not run after the
  control redesign. Its reset check from X passes on the new netlist, and
  ``make synth`` and ``make tmr-netlist`` were run on it.
- The upset campaign (``make campaign``) has not run its 10,000 runs on the
  current RTL. The last full run of seeds 1 to 10,000 was on the RTL from
  before the reset fixes of the data TCM and the AXI responses, the cut of
  the E3 load decoders and the control redesign. Seeds 1 to 7,500 were then
  run on the control redesign (revision deb6216), with no trapped, silent,
  log, hung or crashed run, but without the later mends of the front end,
  the error ranking, the arbiters and the reset (``doc/test_plan.rst``). The
  classes of the squash copies, the replay and repair requests and the stage
  valid bits have run only in a campaign of 200 runs with an even draw over
  the classes, and the proportional draw gave the hold copies one run.
- The unbounded proof of the data TCM arbiter (``ldsp_dtcm_arb`` task
  ``prove`` of ``make formal``) runs without upsets, and so without replays,
  and passed in 224 s alone, 303 s at a load of about 12 and 1,047 s at a
  load of about 20 on 8 cores. The banks kept for a replayed
  access are proved only by the bounded task, to depth 22 with replays,
  repairs, injections and correctable reads. An unbounded proof with replays
  had not finished after 40 minutes. With upsets the DMA wait bound is
  proved only to that depth, and a bounded cover to depth 24 with the same
  upset rules reaches waits of 4 to 11 cycles (11 at step 14). A
  k-induction of the unbounded task (smtbmc, depths 12 and 20) fails on
  the DMA wait bound from unreachable states of the bank holds, so no
  lemma set for it exists yet.
- ``make ci`` takes just over the half hour it aims at. On a clean clone
  it took 1,816 s on 8 cores: the instrumented top-level tests took 1,163 s
  beside 1,121 s of mutants, after a 630 s build of the instrumented
  testbench. The unbounded data TCM proof ran past its hour in CI twice on
  a loaded machine, the second time on the model with the banks' code words
  cut, which had taken 428 s in a run here. ``make ci`` therefore runs that
  proof first, beside the testbench build and the short checks only (191 s
  in the run above), and starts the unit tests and the other proofs when it
  ends. ``make formal`` gives each proof an hour. A core
  token stands for one core, but a unit testbench build runs two compiler
  processes and a mutant copy of the top-level testbench four, so the
  machine is oversubscribed while they build.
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


Weaknesses found
----------------

- Every top-level test, the 100 campaign seeds of the list included, runs
  with ``+verilator+seed+1``, so the random initial values of flops are
  always the same. ``make campaign`` passes each run's own seed instead, and
  on revision b000815 219 of seeds 1 to 300 stopped at a bound assertion
  within the first 230 ns, before any upset. The same happens to
  ``scalar_alu`` and ``kernel_fir`` with other simulator seeds: seeds 4, 6,
  7 and 10 stop at ``a_hold_known_ahead`` at 230 ns, seed 5 at
  ``p_replay_progress``, seed 8 at the program TCM DMA wait bound and seeds
  11 to 13 at the data TCM DMA wait bound, all at 80 ns, while seeds 1, 2,
  3 and 9 pass. With every initial value zero (``+verilator+rand+reset+0``)
  seed 4 passes. The two flops of ``ldsp_reset_sync`` take no reset, so the
  core can run for up to two edges on random state before its reset
  asserts. Whether the checks or the design are wrong has not been worked
  out, and the campaign was not rerun on this revision for this reason.
- The cover point ``cg_dtcm_arbiter.cp_core_hold`` (a core E1 access on a
  bank held by a read-modify-write) can no longer be hit, because the bank
  decision is made a cycle ahead and keeps the core off a held bank. It is
  waived with that reason in ``dv/coverage/ldsp_cover_bins.waive``.
- With the program scrubber walk on, a loop that keeps the walk's line bank
  busy in every cycle (a one-bundle body, or a branch in every bundle) loses
  one fetch read in 64 cycles to the walk. That read can cost the loop one
  cycle, or a taken transfer one cycle more than its two. A loop buffer that
  issues such a body from the fetch buffer, without reading the program TCM
  again, would remove the cost. It is not built.
- The data TCM grant flops of the drain, repair, rewrite, fix and injection
  are not voted. Each of them backs off a bank that the E1 access or a held
  write is using, so one upset can delay a requester but cannot put two on a
  bank. The core grant is carried by the voted hold copies.
- ``tmr_valid_bits`` and the VALID class of the campaign switch every bound
  assertion off with ``$assertoff`` from a valid-bit flip until the first
  squash after it, for at most 30 cycles, because some issue checks expect a
  squash in the very next cycle. The commit checker and the model
  comparison stay on.
- The accumulator read error flags of the MAC unit in E3 and C
  (``vm_ace_e3``, ``vm_aue_e3``, ``vm_ace_c``, ``vm_aue_c``) are outside
  the stage parity. The read returns the raw lanes, so a second upset that
  clears the flag of a correctable read lets the raw lane commit silently.
  The scalar and vector flags travel in issue's control pipe under its
  parity.
- Issue's own tag counter, scoreboard and E1 forward-control flops have no
  parity, so one upset there can pick a wrong operand silently. The campaign
  does not draw them.
- With fetch reading ahead from its own state, program TCM DMA throughput
  under traffic fell from 443.3 to 361.1 MB/s for reads and from 386.3 to
  333.0 MB/s for writes (``ptdma_throughput``), and the longest DMA beat wait
  at the AXI handshakes rose from 6 to 13 cycles (``dma_wait``). Both stay
  inside the specification.
- The netlist test of ``make gate-sim`` runs the kernel tests only. Its
  harness (``dv/gate``) reaches the core through its ports, so it loads both
  TCMs and reads the data TCM back over AXI, compares no register file, runs
  the model after the core halts instead of bundle by bundle, and has no
  bound checkers. The other top-level tests check register files or the
  commit trace, plant upsets or read internal signals by name, and the
  flattened netlist has none of these.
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
- When ``rst_n`` falls inside the setup window of a rising edge of ``clk``, an
  AXI or APB handshake at that edge can be taken in part, because the gated
  ready outputs and the master's own valid change asynchronously. If the
  first synchronizer flop also misses the fall, the core reset comes one
  edge later, and a DMA beat taken in part can be written to the TCM before
  it, with valid check bits, at the row of its captured address. Zero-delay
  simulation cannot show this.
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
