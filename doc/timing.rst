Loughor-DSP timing and area
===========================

The core is laid out with the stock OpenROAD flow scripts for IHP SG13G2 at one
64 MHz clock (15.625 ns). Both TCMs sit on the PDK's single-port SRAM macros
and every other bit of state is a flop. The core is too large for one routed
run on this machine, so it is laid out unit by unit, each unit against the
same port budgets, and the paths between units are timed on the whole core
after global placement.

Port budgets
------------

``syn/ldsp_unit.sdc`` constrains every unit run, both for ``make unit-timing``
and for ``make pnr``. It has one clock of 15.625 ns with 0.3 ns of
uncertainty. The budgets follow from the rule that a signal between units
leaves a flop or a few gates and arrives early in the cycle. The ports get
their budget by name and direction, so the same file serves every unit.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Ports
     - Leave the driver by
     - Arrive at the receiver
     - Earliest change at the receiver
   * - Every other port between units
     - 5.0 ns
     - 5.5 ns
     - 0.1 ns
   * - Scalar register indices out of decode (``dec_srd_idx_r``)
     - 1.0 ns
     - 1.5 ns
     - 0.1 ns
   * - Scalar file read address out of issue (``srf_raddr``)
     - 2.0 ns
     - 2.5 ns
     - 0.1 ns
   * - Scalar file read data and flags (``srf_rdata``, ``srf_rce``, ``srf_rue``, ``srf_rsyn``)
     - 5.5 ns
     - 6.0 ns
     - 0.1 ns
   * - R operands out of issue (``iss_sop_r``)
     - 7.5 ns
     - 8.0 ns
     - 0.1 ns
   * - Taken decision and loop setup out of the scalar unit (``sc_redirect_r``, ``sc_taken_r``, ``sc_target_r``, ``sc_target_row_r``, ``sc_loop_set_r``, ``sc_loop_cnt_r``)
     - 10.0 ns
     - 10.5 ns
     - 0.1 ns
   * - Program line address out of fetch (``fe_line_f1``, ``fe_row_f1``)
     - 11.5 ns
     - 12.0 ns
     - 0.1 ns
   * - Load-store request, bank set and row formed in R (``ls_core_*_r``)
     - 11.0 ns
     - 11.5 ns
     - 0.1 ns
   * - Core decision out of the data TCM (``dt_core_win_r``)
     - 13.5 ns
     - 14.0 ns
     - 0.1 ns
   * - TCM read data (``pt_line0_f2``, ``pt_line1_f2``, ``dt_rdata_e2``)
     - 9.0 ns
     - 9.5 ns
     - 0.1 ns
   * - Ports of the core (AXI and APB)
     - 9.375 ns
     - 6.25 ns
     - 0.5 ns

A maximum output delay is the period less the departure time, so an ordinary
output has ``set_output_delay -max 10.625``. An output has a minimum output
delay of 0, so it never changes before the clock, and an input is taken to
change 0.1 ns after the clock at the earliest, the clock-to-output of a flop
at the fast corner. Every receiving unit therefore repairs its own hold from
0.1 ns. The 0.5 ns between departure and arrival is left for the wire
between units. Inputs are driven by ``sg13g2_buf_4`` and outputs load
0.02 pF. The reset of a unit leaves the reset synchronizer and is timed like
any other input, as recovery and removal. The APB slave and the port reset
of the AXI slave follow the ``rst_n`` pin through one gate and take the core
port budget instead. So does the write data of the scrubber and injection
units (``apb_wdata``), which comes straight from ``pwdata``.

Port delays count from the clock at a flop of the unit (``-reference_pin``),
not from the clock port. The other units have clock trees too, and a delay
counted from the port would call for a hold buffer as long as the insertion
delay on every input. Before clock tree synthesis the two are the same.

The two paths that must cross units late in their cycle start at the same R
operands, so the split begins at the register indices of decode:

- The indices leave decode from flops and pass through issue as wires (1.0 ns
  and 2.0 ns). The scalar file gets 3.0 ns for its 32-word read mux and issue
  1.5 ns for the operand bypass, whose select is registered.
- The taken decision reaches the program TCM address. The scalar unit gets
  2.0 ns for the compare and the taken select, fetch 1.0 ns for the select of
  target against sequential line, and the program TCM 3.3 ns for its bank
  select and the fan-out to the macro address pins. The program TCM decides
  its redirect grant a cycle ahead, so ``fe_redirect_f1`` keeps the ordinary
  budget.
- The load-store address, bank set and overlap reach the grant flops of the
  data TCM. The load-store unit gets 3.0 ns for the address adder, word span,
  bank set and overlap compare, which run in parallel, and the data TCM
  3.8 ns for the bank priority and the whole-access grant. The ports are
  matched by the pattern ``ls_core_*_r``, so a request port of R must be
  named that way.
- The core grant is not a flop of the data TCM. It is registered in the
  voted hold copies of the load-store unit, so the decision for the access
  entering E1 (``dt_core_win_r``) goes back to that unit in the same cycle.
  The data TCM gets 2.0 ns from the bank set to the decision and the
  load-store unit 1.3 ns for the hold select and the fan-out to its six
  copies, which brings this branch to the same 15.3 ns as the grant flops.

The TCM read data is not a control signal, but it leaves a macro 7.3 ns to
7.5 ns after the clock and is only captured or checked in the next unit, so
it gets a budget of its own. ``syn/ldsp_core.sdc`` keeps the budgets of the
whole core, with 6.25 ns (max) and 0.5 ns (min) on every port, ``rst_n``
included, and a false path from the interrupt, halt and run inputs, which
enter only through the two-flop synchronizer ``ldsp_sync``.

Unit timing
-----------

``make unit-timing UNIT=<module>`` synthesizes one module of
``rtl/ldsp_core.f`` with everything below it and times it at the slow corner
(1.08 V, 125 C) against ``syn/ldsp_unit.sdc``. The script is
``syn/unit_timing.sh TREE MODULE OUTDIR``, so it runs on any tree with the
budgets of this one. It writes ``summary.txt`` and the full paths in
``paths.txt``.

- Yosys flattens the module and maps it with ``abc -D 15625`` against the
  slow-corner liberty. Adders come out of ``synth`` as Brent-Kung carry trees
  and ABC maps them for delay, so they are not ripple chains. The flow's own
  synthesis is not used here.
- The SRAM macros are black boxes from ``syn/ldsp_macros_bb.v`` with the
  timing of their slow-corner liberty.
- The nets are not placed, and no wire-load model is used (the liberty's
  ``Zero`` model). A wire-load model charges a net of a few hundred loads tens
  of nanoseconds, which says nothing about the logic. Large nets are buffered
  by gain instead (``repair_design -pre_placement``), and these buffers count
  in the logic depth. The figures therefore have no wires.
- The summary gives the worst setup path of each group (input to flop, flop
  to flop, flop to output, input to output) and of the reset, with its start
  and end point and the number of cells between them. A flop or macro output
  is a start point, a flop or macro input an end point.
- The lines ``reset-setup`` and ``reset-hold`` give the worst path from
  ``rst_n`` through the clear pins of the flops to an SRAM macro input. The
  reset asserts at an edge, and the macro must see these inputs settled at
  the next one. Paths through clear pins are searched for these lines only,
  because a flop held in reset ignores its D input.
- For the APB slave, the line ``reset-output`` gives the worst path from
  ``rst_n`` through the clear pins to an output, against the output budget.
  The slave is reset two edges ahead of the units it writes, so an enable
  that a late fall of ``rst_n`` clears must still reach them before the next
  edge.

Note that an input-to-output path between two ordinary ports cannot meet the
budgets (it arrives at 5.5 ns and must leave by 5.0 ns), because such a path
breaks the rule it is derived from.

The figures below are from ``make unit-timing`` on the RTL of revision
``90a10de`` with the budgets above. They cover every unit of ``make pnr``
and the store buffer (``ldsp_stbuf``), which is timed alone because its
overlap check sits on the late load-store path inside the load-store unit.
Slacks are in ns, and the logic depth of each worst path is given in
parentheses. The scalar unit was timed again once the loop setup
(``sc_loop_set_r``, ``sc_loop_cnt_r``) took the budget of the taken decision,
which it had missed by 6.87 ns as an ordinary port, decode and fetch once
the front end took its own take (see D take on the full flag), the APB
slave once its write targets were decoded into flops (see APB slave), and
the commit unit once the count of late control words left a flop (see Late
control word count). The vector file and the accumulators were timed again
once their read ports returned raw data, and the vector file with its
decoded read select.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 14 14 14 14

   * - Module
     - Cells
     - Worst (ns)
     - Failing
     - Input to flop
     - Flop to flop
     - Flop to output
     - Input to output
   * - ``ldsp_fetch``
     - 14,353
     - -1.58
     - 20
     - 2.28 (14)
     - 8.59 (30)
     - -0.36 (27)
     - -1.58 (6)
   * - ``ldsp_ptcm``
     - 4,664
     - -4.31
     - 5
     - 2.96 (1)
     - 7.43 (2)
     - 0.45 (21)
     - -4.31 (18)
   * - ``ldsp_decode``
     - 4,066
     - -2.20
     - 1
     - 1.41 (18)
     - 11.61 (19)
     - 0.22 (0)
     - -2.20 (7)
   * - ``ldsp_issue``
     - 42,491
     - -3.54
     - 1,688
     - 4.00 (34)
     - 9.58 (33)
     - 1.02 (21)
     - -3.54 (19)
   * - ``ldsp_scalar``
     - 5,643
     - -2.14
     - 61
     - 1.67 (43)
     - 7.40 (41)
     - 0.67 (19)
     - -2.14 (8)
   * - ``ldsp_srf``
     - 26,125
     - -5.10
     - 240
     - 3.53 (33)
     - 9.53 (30)
     - 0.54 (24)
     - -5.10 (25)
   * - ``ldsp_vrf``
     - 76,992
     - -5.57
     - 1,640
     - 3.14 (34)
     - 9.46 (28)
     - 0.69 (17)
     - -5.57 (23)
   * - ``ldsp_acc``
     - 30,142
     - -5.32
     - 784
     - 3.13 (31)
     - 9.29 (26)
     - 0.67 (15)
     - -5.32 (19)
   * - ``ldsp_vmac``
     - 54,102
     - -1.81
     - 293
     - -0.57 (63)
     - 4.64 (63)
     - 3.50 (5)
     - -1.81 (6)
   * - ``ldsp_valu``
     - 20,315
     - -1.97
     - 1
     - 3.58 (35)
     - 9.92 (34)
     - 3.49 (5)
     - -1.97 (6)
   * - ``ldsp_lsu``
     - 58,239
     - -3.64
     - 727
     - -0.71 (42)
     - 5.18 (57)
     - -2.12 (41)
     - -3.64 (37)
   * - ``ldsp_stbuf``
     - 34,619
     - -4.39
     - 683
     - 2.55 (37)
     - 5.60 (50)
     - -1.86 (38)
     - -4.39 (20)
   * - ``ldsp_dtcm``
     - 36,529
     - -5.15
     - 128
     - -2.06 (69)
     - 3.19 (68)
     - -1.55 (36)
     - -5.15 (26)
   * - ``ldsp_commit``
     - 14,493
     - -5.55
     - 1,768
     - 1.86 (42)
     - 3.57 (57)
     - -2.63 (35)
     - -5.55 (27)
   * - ``ldsp_errctl``
     - 3,840
     - 2.84
     - 0
     - 2.84 (32)
     - 8.93 (33)
     - 4.38 (0)
     - no path
   * - ``ldsp_repair``
     - 320
     - 3.84
     - 0
     - 7.48 (13)
     - 12.94 (11)
     - 3.84 (3)
     - no path
   * - ``ldsp_scrub``
     - 719
     - 2.65
     - 0
     - 5.73 (17)
     - 10.73 (18)
     - 2.65 (12)
     - no path
   * - ``ldsp_inject``
     - 333
     - -1.92
     - 2
     - 8.24 (7)
     - 12.39 (13)
     - 2.23 (12)
     - -1.92 (6)
   * - ``ldsp_apb``
     - 1,258
     - 4.39
     - 0
     - 6.95 (11)
     - 13.90 (7)
     - 4.39 (0)
     - no path
   * - ``ldsp_axi``
     - 5,704
     - 2.66
     - 0
     - 8.85 (0)
     - 10.51 (19)
     - 2.66 (8)
     - no path
   * - ``ldsp_sync``
     - 2
     - 4.40
     - 0
     - 9.62 (0)
     - 14.89 (0)
     - 4.40 (0)
     - no path

Every flop-to-flop path meets the period in every unit, the closest being
the data TCM arbiter with 3.19 ns of slack. The error control, repair
sequencer, scrubber, AXI slave and synchronizer meet every budget. The paths
that fail fall into three groups.

Logic too deep for a path that has to stay inside the unit:

- ``ldsp_lsu``: ``iss_sop_r`` to ``ls_core_req_r`` (-3.64 ns, 37 cells),
  the load-store share of the late path. The path runs through a chain of
  ``nand3`` carry stages in the address adder, and the end word of the
  access and the compare over the store buffer can only start from its sum,
  so the three run in series and take 6.3 ns of a 3 ns share. Timed alone,
  the overlap check (``check_word_i`` to ``overlap_o`` of ``ldsp_stbuf``)
  takes 20 cells and misses by 4.39 ns. The same operands reach the E1
  pointer register through the adder with -0.71 ns.
- ``ldsp_dtcm``: the decision for the next cycle is made behind the grants
  of this cycle. The E1 request (``ls_core_req_e1``) passes through the
  repair, rewrite, injection and late DMA grants and then through the whole
  priority order, so it reaches the DMA promotion flop ``dma_lost_q``
  through 69 cells (-2.06 ns) and ``dt_core_win_r`` 0.88 ns after its late
  budget. The bank set of R reaches ``dt_core_win_r`` with 0.13 ns to
  spare, but ``dma_lost_q`` 1.06 ns after the 3.8 ns share of the data TCM.
- ``ldsp_commit``: the control registers to the report slots of error
  control (``cm_rev_valid``, -2.63 ns, 35 cells). The slots are picked in C
  from the SECDED decode of every control word.
- ``ldsp_vmac``: the tag of C to the read-out data register (-0.57 ns,
  63 cells). ``ldsp_lsu``, ``ldsp_dtcm`` and ``ldsp_fetch`` send a decoded
  value from registers too late for an ordinary output: the store-buffer
  entry error (``ls_sb_err_syn``, -2.12 ns), the read-modify-write events
  (``dt_rmw_ue``, -1.55 ns) and the two-line request (``last_line_q`` to
  ``fe_redirect_f1``, -0.53 ns).

A decision formed from this cycle's inputs and sent to another unit. Such a
path enters and leaves through ordinary ports, so it can never meet the
budgets, and in the core it breaks the rule that control leaves a flop:

- ``ldsp_ptcm``: ``fe_replay_f1`` to the fetch grant ``pt_gnt_f1``
  (-4.31 ns, 18 cells). The sequential and two-line grants are decided from
  the request of this cycle and return to fetch.
- ``ldsp_dtcm``: the E1 request to the grants of the late arrivals
  (``dt_scr_gnt`` -5.15 ns, ``dt_dma_gnt`` -5.07 ns) and to the drain,
  injection and repair grants.
- ``ldsp_issue``: the register indices of decode to ``iss_issue_r``
  (-3.54 ns, 19 cells).
- ``ldsp_commit``: the parity error of a slot (``va_par_err_c``) to the
  commit enable ``cm_commit_c`` (-3.40 ns), the fatal event (-4.41 ns) and
  the other event outputs to error control.

Ports whose budget does not match their use:

- ``ldsp_srf``, ``ldsp_vrf`` and ``ldsp_acc``: a repair request or read
  address to the read error flags (-5.10 ns, -5.57 ns and -5.32 ns). The
  scalar file has a split of its own for the R read, but the vector file and
  the accumulators are timed as ordinary ports. The read data of the vector
  file and the accumulators bypasses the decoder, so only the flags and the
  syndrome carry its depth.
- ``ldsp_commit``: 1,665 of its 1,768 failing endpoints, among them
  ``iss_pc_c`` to ``cm_trc_next_pc`` (-5.55 ns), are outputs of the commit
  trace, which only the testbench reads and ``make synth`` removes.
- ``ldsp_valu``, ``ldsp_vmac``, ``ldsp_scalar`` and ``ldsp_inject``: the
  parity injection to the parity error outputs (-1.97 ns, -1.81 ns and
  -2.14 ns) and the slot valid of
  C to ``ij_done`` (-1.92 ns), a few gates between ordinary ports.

These figures have no wires. The paths between units are timed on the whole
core under "Timing of the whole core" below.

D take on the full flag
~~~~~~~~~~~~~~~~~~~~~~~

Decode now sends the front end its registered buffer full flag
(``dec_full_d``) in place of the take, and the aligner and fetch form their
own take from it (``doc/microarchitecture.rst``, D to R buffer). We ran
``make unit-timing`` for both modules on the revision before this change and
on this one.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 14 14 14 14

   * - Module
     - Cells
     - Worst (ns)
     - Failing
     - Input to flop
     - Flop to flop
     - Flop to output
     - Input to output
   * - ``ldsp_decode`` before
     - 4,041
     - -6.42
     - 2
     - 1.34 (19)
     - 11.60 (20)
     - 0.22 (0)
     - -6.42 (4)
   * - ``ldsp_decode`` after
     - 4,066
     - -2.20
     - 1
     - 1.41 (18)
     - 11.61 (19)
     - 0.22 (0)
     - -2.20 (7)
   * - ``ldsp_fetch`` before
     - 14,814
     - -1.66
     - 30
     - 2.53 (18)
     - 8.46 (29)
     - -0.53 (26)
     - -1.66 (4)
   * - ``ldsp_fetch`` after
     - 14,353
     - -1.58
     - 20
     - 2.28 (14)
     - 8.59 (30)
     - -0.36 (27)
     - -1.58 (6)

In decode ``sc_redirect_r`` now ends at five flops: the valid bits of the R
register and of the buffer, the full flag and the parity bits of R and of
the buffer. The latest is the R parity with 1.41 ns of slack. The one path
left in decode is the parity injection, ``ij_index`` to ``dec_par_r``
(-2.20 ns), which was failing before as well, behind the take.

In fetch the redirect also enables the kept corrected word now, which adds
about 160 loads to it. Its worst path to a flop (a fetch loop count flag)
has 2.28 ns of slack, against 2.68 ns before. Its share of the path to the
program TCM address (``sc_redirect_r`` to ``fe_line_f1`` and ``fe_row_f1``,
1.0 ns) misses by 0.22 ns, against 0.18 ns before, and must be checked again
after placement. The worst failing paths of fetch are the ones it had
before, ``cm_fetch_en`` and ``last_line_q`` to ``fe_redirect_f1``.

APB slave
~~~~~~~~~

``ldsp_apb`` used to decode its register writes from ``psel``, ``penable``,
``pwrite`` and ``paddr`` in the access phase. These are core ports that
arrive at 6.25 ns, so the write enables to the scrubber and injection units
could not leave by 5.0 ns. The slave now decodes every write target into a
flop of its own in the setup phase, or in the access phase that waits for
``pready`` after reset, and that flop is the enable in the access phase that
follows. The registers are written at the same edge with the same data as
before. ``make unit-timing UNIT=ldsp_apb`` before and after the change gives:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24

   * - Line
     - Decode in the access phase
     - Decode flops
   * - Worst setup slack, failing endpoints
     - -2.89 ns, 7
     - 4.39 ns, 0
   * - Input to flop
     - 6.76 ns (12)
     - 6.95 ns (11)
   * - Flop to flop
     - 13.68 ns (7)
     - 13.90 ns (7)
   * - Flop to output
     - 3.78 ns (4)
     - 4.39 ns (0)
   * - Input to output
     - -2.89 ns (6), ``paddr`` to ``apb_inj_array_we``
     - no path
   * - Reset (recovery)
     - 8.52 ns (2)
     - 8.49 ns (2)
   * - ``reset-output``
     - -2.64 ns (6), to ``apb_inj_arm_we``
     - -2.33 ns (3), to ``apb_boot``
   * - Cells, area after buffering
     - 1,176, 15,849 um2
     - 1,258, 16,319 um2

The ``reset-output`` figures of the first column come from the same script
run on the tree before the change (``syn/unit_timing.sh TREE ldsp_apb OUT``).
Every group meets its budget, but ``reset-output`` does not, because an
output cleared by a fall of ``rst_n`` at 6.25 ns cannot leave by 5.0 ns. The
receiving units have not been timed against the later arrival (see
``doc/known_issues.rst``).

Late control word count
~~~~~~~~~~~~~~~~~~~~~~~

Commit counts the failing control words past the two report slots
(``cm_rev_more``) from the SECDED decode of all 19 words. The count used to
go to the error counters in the cycle it was formed. Commit now registers it,
and error control adds it a cycle later (``doc/microarchitecture.rst``,
Replay and repair). We ran ``make unit-timing UNIT=ldsp_commit`` on revision
8ae971e and on this one.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 14 14 14 14

   * - Module
     - Cells
     - Worst (ns)
     - Failing
     - Input to flop
     - Flop to flop
     - Flop to output
     - Input to output
   * - ``ldsp_commit`` before
     - 14,366
     - -6.76
     - 1,773
     - 2.26 (42)
     - 5.91 (51)
     - -6.76 (54)
     - -5.77 (29)
   * - ``ldsp_commit`` after
     - 14,493
     - -5.55
     - 1,768
     - 1.86 (42)
     - 3.57 (57)
     - -2.63 (35)
     - -5.55 (27)

The count now leaves its flop with 4.40 ns to spare, and the path into that
flop is the deepest of the unit (57 cells, 3.57 ns of slack). The worst path
of the unit is the commit trace, which ``make synth`` removes. We also ran
``report_checks`` to each output on the netlist and constraints of these
runs. The other outputs that are formed from the decoded control words in
the same cycle still fail. The slot outputs carry the two reported words,
and the worst paths of the last three start at a control word as well:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Output, worst path from a flop
     - Before
     - After
   * - ``cm_rev_valid``
     - -2.57 ns (31)
     - -2.63 ns (35)
   * - ``cm_rev_ue``
     - -2.22 ns (32)
     - -2.36 ns (34)
   * - ``cm_rev_syn``
     - -2.36 ns (33)
     - -2.37 ns (35)
   * - ``cm_fatal_ev``
     - -1.10 ns (29)
     - -1.04 ns (27)
   * - ``cm_ev_valid``
     - -0.33 ns (24)
     - -0.20 ns (24)
   * - ``cm_commit_c``
     - -0.11 ns (25)
     - -0.03 ns (23)

Registering the slots and the fatal event would take flops of their own and
would move the log entry, ERRIRQ and the NONE event of a fatal halt to the
cycle after the halt, and the commit enable decides the bundle in C, so they
are left for a change of their own. The paths from the slot parity
inputs to ``cm_commit_c`` and ``cm_fatal_ev`` are the same RTL as before but
were mapped a little deeper (-3.40 ns and -4.41 ns against -3.16 ns and
-4.15 ns).

Error control now also gates the late count with the counter clear and keeps
one more flop. ``make unit-timing UNIT=ldsp_errctl`` on this revision still
meets every budget, with 2.92 ns of slack from ``axi_err_array`` to an error
counter.

Layout unit by unit
-------------------

``make pnr`` runs the flow once for each top-level unit of ``ldsp_core``, one
run after the other, in ``$(BUILD)/pnr``. ``UNIT=<module>`` runs one of them,
and ``UNIT=ldsp_core`` lays out the whole core with ``syn/ldsp_core.sdc``.
``syn/config.mk`` takes the unit as its design name, so the runs share one
configuration and keep their results apart under the unit's name. A unit with
two modules in the unit table (decode and issue, the vector register file and
the accumulators) is run per module, which also keeps every run under 60,000
cells.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - Front end
     - ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``
   * - Corners
     - ``slow`` (1.08 V, 125 C) and ``fast`` (1.32 V, -40 C, macros -55 C)
   * - Constraints
     - ``syn/ldsp_unit.sdc`` for a unit, ``syn/ldsp_core.sdc`` for the core
   * - Floorplan of a unit without macros
     - ``CORE_UTILIZATION = 40``, square, core 20 um inside the die
   * - Floorplan of a TCM
     - 2400 x 2400 um die for the data TCM (32 macros), 1800 x 1800 um for
       the program TCM (6 macros), 20 um macro halo, macro power grid of
       ``syn/ldsp_pdn.tcl`` without a halo
   * - Smallest units
     - ``ldsp_sync``, ``ldsp_repair`` and ``ldsp_inject`` get a 160 x 160 um
       die, because the power ring needs a core of 100 um
   * - Placement
     - density 0.60, timing- and routability-driven (the whole core 0.55,
       routability-driven only)
   * - Repair margins
     - ``HOLD_SLACK_MARGIN = 0.05`` for a unit and 0.2 for the whole core,
       ``SETUP_SLACK_MARGIN = 0``
   * - Hold buffers
     - up to 50 % of the cells of a unit (``syn/ldsp_repair.tcl``), where
       the flow stops at 20 %
   * - Final report
     - ``syn/ldsp_signoff.tcl`` writes ``6_signoff.rpt`` with the unrouted
       net count, setup and hold of each corner on the extracted design, and
       the reset assertion at the macro inputs (``no path`` in a unit
       without macros)

The floorplan step normally runs a setup repair before placement. On an
unplaced netlist it would size cells against wire-load models, so we set
``REMOVE_ABC_BUFFERS`` instead. ``make pnr-report`` (and ``make pnr`` at its
end) runs ``syn/pnr_report.py``, which reads every run's route metrics,
final metrics and ``6_signoff.rpt`` and prints one line per unit. It fails
when a report or one of its figures is missing, and with a separate status
when a unit has an unrouted net, a router DRC violation or a negative setup
or hold slack at either corner, the reset lines at the macros included.
Recovery and removal of the reset count as setup and hold in that report.

``ldsp_axi`` is the first unit laid out to the end, a unit that the
control-path changes do not touch. It ran with two threads and took
29 minutes on the shared machine, most of it global and detailed routing.
It was timed with 6.0 ns on the AXI ports, before the core port budget
became 6.25 ns, and has not been run again::

    make pnr UNIT=ldsp_axi JOBS=2

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - ``ldsp_axi`` after routing and extraction
     - Slow corner
     - Fast corner
   * - Worst setup slack
     - 1.058 ns
     - 3.245 ns
   * - Worst hold slack
     - 0.396 ns
     - 0.018 ns
   * - Reset recovery, worst slack
     - 7.543 ns
     - 8.929 ns
   * - Reset removal, worst slack
     - 0.454 ns
     - 0.050 ns
   * - Unrouted nets, of 7,783 signal nets
     - 0
     -
   * - Router DRC violations
     - 0
     -
   * - Standard cells and area
     - 7,598, 135,641 um2
     -

The worst setup path ends at the ``axi_dt_addr`` output and the worst hold
path at a flop of the write queue. The hold repair after clock tree synthesis
added 1,561 buffers (23 % of the area), mostly on the data inputs of the
read, write and error queues, which take the TCM data and the AXI write data
straight into flops. The recovery and removal figures are from a separate
timing run on the final design with the extracted parasitics, because the
flow's reports do not list them apart.

``ldsp_apb`` was first run while its write enables were decoded from
``paddr`` in the access phase, an input-to-output path that can never meet
its budget. That run was stopped in global routing, where the setup repair
was still at work on these paths after 18 minutes. With the write decode in
flops the unit was run to the end with two threads in 49 minutes, most of
it global and detailed routing::

    make pnr UNIT=ldsp_apb JOBS=2

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - ``ldsp_apb`` after routing and extraction
     - Slow corner
     - Fast corner
   * - Worst setup slack (recovery included)
     - 3.497 ns
     - 4.201 ns
   * - Worst hold slack (removal included)
     - 0.375 ns
     - 0.030 ns
   * - Unrouted nets, of 3,359 signal nets
     - 0
     -
   * - Router DRC violations
     - 0
     -
   * - Standard cells and area
     - 2,462, 28,477 um2
     -

The worst setup path ends at the ``apb_boot`` output and the worst hold path
at a PRDATA flop. Most of the 1,285 timing repair buffers are the port
buffers that placement puts on the 919 inputs and 75 outputs, many of them
the status words of the read mux. The hold repair after clock tree synthesis
added 118. The sign-off lines of the reset assertion at the macros read
``no path``, because the unit has no macros. This run was made before the
log and counter clears moved from a second flop onto their decode flops, and
it has not been repeated since.

Runs of the small units
~~~~~~~~~~~~~~~~~~~~~~~

On revision 90a10de we ran the small units without macros, one after the
other with two threads on the shared machine
(``make pnr UNIT=<unit> JOBS=2``). The figures are from ``make pnr-report``
after routing and extraction, with slacks in ns. Every unit in the table
has every net routed and no router DRC violation, and every unit but
``ldsp_inject`` has no negative setup or hold slack at either corner.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 11 11 11 11 9 9

   * - Unit
     - Cells
     - Area (um2)
     - Setup, slow
     - Setup, fast
     - Hold, slow
     - Hold, fast
     - DRC
     - Unrouted
   * - ``ldsp_sync``
     - 12
     - 229
     - 3.651
     - 4.260
     - 0.545
     - 0.078
     - 0
     - 0 of 11
   * - ``ldsp_repair``
     - 481
     - 7,298
     - 2.286
     - 3.686
     - 0.463
     - 0.027
     - 0
     - 0 of 492
   * - ``ldsp_scrub``
     - 1,284
     - 22,983
     - 2.440
     - 3.787
     - 0.416
     - 0.034
     - 0
     - 0 of 1,301
   * - ``ldsp_inject``
     - 799
     - 12,496
     - -2.162
     - -1.343
     - 0.439
     - 0.051
     - 0
     - 0 of 832

Most of each run is pin access in global and detailed routing, which took
5.5 and 10 minutes of the 25 minutes of ``ldsp_repair`` at a load average
of 15 to 21. ``ldsp_scrub`` took 15 minutes. Hold buffers are a large part
of each unit, because every input is taken to change 0.1 ns after the clock
and most inputs go straight into flops: 159 of the 481 cells of
``ldsp_repair`` and 562 of the 1,284 of ``ldsp_scrub``, close to the 50 %
limit of ``syn/ldsp_repair.tcl``. The worst hold slack at the fast corner
of these two is below the 0.05 ns repair margin, because the repair works
on estimated wires before detailed routing. ``ldsp_sync`` is laid out with
its default width of one bit, two flops, while the core holds it ten bits
wide.

``ldsp_inject`` took 18 minutes and fails setup at two outputs,
``ij_par_fire`` and ``ij_done``, which are formed from the slot valid
inputs (``sc_slot_v_c`` and the others) in the same cycle.
``make unit-timing`` gave -1.92 ns from ``sc_slot_v_c`` to ``ij_done``, and
the setup repair after clock tree synthesis gave up on it at -2.19 ns. Its
hold repair added 469 buffers to the 799 cells.

``ldsp_errctl`` was stopped after 41 minutes in detailed routing. The hold
repair after clock tree synthesis added 1,022 buffers for 1,223 failing
endpoints, and the unit came to 6,285 cells (90,843 um2) with 3.13 ns of
setup and 0.07 ns of hold slack in the flow's metrics after global routing
(``5_1_grt.json``), which had no overflow. The detailed router left 3,762
violations after its first pass, mostly Metal2 spacing and shorts, 1,618
after its second and 1,463 after its third, at 5 to 7 minutes a pass. The
utilization of the core was 38 % at the floorplan, 44 % after placement and
56 % after the hold repair, the densest of the runs so far.

The first ``ldsp_sync`` run routed cleanly and then stopped in the final
report, where the reset lines of ``syn/ldsp_signoff.tcl`` searched for paths
to the macro inputs of a unit without macros (``STA-0511``). Those lines now
read ``no path`` in such a unit. The final reports of the four finished runs
were made again with the sign-off of this revision
(``make pnr UNIT=<unit> PNR_TARGET=do-6_report``), with the same figures.

The power grid of a TCM run and of the whole core is ``syn/ldsp_pdn.tcl``.
The first whole-core run reported 135 missing Metal1-to-TopMetal1 vias. A new
whole-core floorplan (``make pnr UNIT=ldsp_core PNR_TARGET=floorplan`` with
the netlist of ``make synth``) reported 90, all on two VSS stripes that run
2 um beside the sides of one data TCM check macro. The 2 um halo of the macro
grid ended the Metal1 rails under those stripes, and the via stack did not
fit on the part of the stripe that was left. The macro grid now has no halo.
With it, the power grid of the same floorplan has every via (no
``PDN-0110`` warning).

Area per unit
-------------

``make synth`` maps the core to SG13G2 cells with the unit hierarchy kept.
Yosys optimizes across the unit boundaries (``synth -hieropt``), so logic that
only feeds the testbench trace outputs of the commit unit is removed as in
the flat flow. The table gives each unit with everything below it, from
``$(BUILD)/synth/area.txt`` (``$(BUILD)/synth/area_units.txt`` has the next
level down). Areas are from the slow-corner liberty and include the SRAM
macros of the two TCMs.

.. list-table::
   :header-rows: 1
   :widths: 16 14 12 16 16 12

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Flop area (um2)
     - Share
   * - dtcm
     - 33,031
     - 2,877
     - 3,491,898
     - 140,941
     - 38.2 %
   * - ptcm
     - 4,574
     - 341
     - 1,276,707
     - 16,705
     - 14.0 %
   * - vrf
     - 57,055
     - 4,992
     - 979,269
     - 244,552
     - 10.7 %
   * - lsu
     - 43,618
     - 4,685
     - 694,400
     - 229,513
     - 7.6 %
   * - vmac
     - 50,159
     - 2,954
     - 638,845
     - 144,713
     - 7.0 %
   * - issue
     - 29,333
     - 2,271
     - 424,305
     - 111,254
     - 4.6 %
   * - acc
     - 26,210
     - 3,008
     - 410,308
     - 147,358
     - 4.5 %
   * - srf
     - 19,828
     - 1,248
     - 307,491
     - 61,138
     - 3.4 %
   * - valu
     - 18,234
     - 1,098
     - 258,463
     - 53,790
     - 2.8 %
   * - fetch
     - 12,091
     - 1,102
     - 181,444
     - 53,986
     - 2.0 %
   * - commit
     - 11,962
     - 752
     - 161,859
     - 36,840
     - 1.8 %
   * - axi
     - 4,735
     - 1,125
     - 98,190
     - 55,112
     - 1.1 %
   * - scalar
     - 5,131
     - 452
     - 71,398
     - 22,143
     - 0.8 %
   * - errctl
     - 3,376
     - 615
     - 54,627
     - 30,128
     - 0.6 %
   * - decode
     - 2,736
     - 275
     - 42,456
     - 13,472
     - 0.5 %
   * - scrub
     - 628
     - 209
     - 14,309
     - 10,239
     - 0.2 %
   * - apb
     - 967
     - 66
     - 12,347
     - 3,233
     - 0.1 %
   * - inject
     - 297
     - 93
     - 7,227
     - 4,556
     - 0.1 %
   * - repair
     - 246
     - 42
     - 4,414
     - 2,058
     - 0.0 %
   * - sync
     - 20
     - 20
     - 980
     - 980
     - 0.0 %
   * - core total
     - 325,256
     - 28,225
     - 9,146,882
     - 1,382,709
     - 100.0 %

After the control redesign ``make synth`` gives 328,406 cells with the
macros (28,878 flops, 9,216,363 um2), 3,150 cells more than the table below.
Most of the growth is in the load-store unit (45,806 cells, up from 43,618),
which now holds the store-buffer head registers and the hold copies, and in
decode (3,721 cells, up from 2,736), which holds the D to R buffer.

The table is from the revision with both rounds of timing changes and with
the E3 load correction cut to the nine words a load can use. The standard
cells take 4.90 mm2 (325,256 cells with the 38 macros counted as cells,
28,225 flops) and the macros 4.25 mm2. The first table of these
notes, 266,418 cells, was taken before the repair, injection and scrubber
ports of the register files and TCMs were connected, which is where the
vector file, the accumulators and the scalar file grew. The timing changes
added the registered E1 address fields and their parity to the load-store
unit and removed the E3 source of the R vector forward from issue.

Of the data TCM, 3.03 mm2 are macros and 0.46 mm2 are the bank arbiters and
read-modify-write paths. Of the program TCM, 1.22 mm2 are macros. The
standard-cell area is therefore led by the vector register file (0.98 mm2),
the load-store unit (0.69 mm2), the MAC (0.64 mm2), issue (0.42 mm2) and the
accumulators (0.41 mm2). Flops are 28 % of the standard-cell area.

Where area buys no protection or throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most of the area is the specified width (five 256-bit read ports, sixteen MAC
lanes, a nine-word store buffer entry) and its code bits. We looked at two
places where the logic seemed to do the same work twice.

- Issue held two forwarding networks per operand class. The R network of the
  vector operands only feeds the E1 operand registers, and a producer that
  is in E3 when its consumer is in R is in C during the consumer's first E1
  cycle, where the E1 network reaches it. The E3 source of ``u_vfwd_r`` is
  therefore removed, and issue went from 467,212 to 423,836 um2.
- Load correction in ``ldsp_lsu_align`` ran a full decoder on each of the 16
  bank words in E3, although E2 has already registered their syndromes.
  Correcting from the registered syndromes would roughly halve the unit
  (7,279 to 3,760 generic cells in a trial), but the full decoders also
  correct a flip in the E3 raw data register, which nothing else protects.
  A load uses at most nine words, so the unit now rotates the raw code words
  first and decodes only those nine, each from its own E3 code word. A Yosys
  ``synth`` of the unit alone went from 7,056 to 4,572 generic cells.

Timing of the whole core
------------------------

The paths between units are timed on the whole core after global placement.
The netlist of ``make synth`` is given to the flow, which runs floorplan,
macro placement, power grid, global placement and its repair step (stage
``3_4_place_resized``), and ``make pnr-place-timing`` then reports setup at
the slow corner and hold at the fast corner with placement parasitics,
before clock tree synthesis::

    make pnr UNIT=ldsp_core JOBS=3 PNR_NETLIST=$(BUILD)/synth/ldsp_core_syn.v \
      PNR_TARGET=$(BUILD)/pnr/results/ihp-sg13g2/ldsp_core/base/3_4_place_resized.odb
    make pnr-place-timing

The first run took 72 minutes with three threads. The run with the flow's own
synthesis was not finished; its synthesis alone took 88 minutes and gave
578,637 cells, about 2.3 mm2 more standard cells than ``make synth``.
Routability-driven placement of the whole core ended with 14 % of the global
routing tiles overflowed (weighted congestion 1.12 on Metal2 to Metal5).

.. list-table::
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Figure (slow corner, placement parasitics)
     - First run
     - Round 1
     - Control redesign
     - Revision 8ae971e
   * - Worst setup slack
     - -38.29 ns
     - -26.68 ns
     - -20.16 ns
     - -20.52 ns
   * - Total negative slack
     - -251,079 ns
     - -293,991 ns
     - -168,218 ns
     - -177,828 ns
   * - Failing endpoints (clk group)
     - 21,603
     - 22,478
     - 20,440
     - 21,258
   * - Worst reset recovery slack
     - -0.42 ns
     - -1.27 ns
     - 4.44 ns
     - 4.49 ns
   * - Worst hold slack, fast corner, before clock tree
     - -0.35 ns
     - -0.21 ns
     - -0.24 ns
     - -0.24 ns
   * - Cells after repair, macros included
     - 314,027
     - 383,849
     - 391,555
     - 389,218

The control redesign was placed on revision 90a10de, before the D take and
APB changes, with ``make synth`` (36 minutes), placement to
``3_4_place_resized`` with three threads (76 minutes, 17 % of the global
routing tiles overflowed) and ``make pnr-place-timing`` (6 minutes). Its
worst path starts at a register index flop of decode and ends at a grant
flop of the data TCM, which is the late load-store path of the port budgets.
The index reaches the scalar file at 3.9 ns through a chain of fan-out
buffers and leaves its read mux at 13.8 ns, against the 5.5 ns of its
budget. The R bypass of issue takes it to 15.7 ns, the address generator to
19.3 ns, the store-buffer overlap and the request of the load-store unit to
28.6 ns, and the data TCM decision to 35.3 ns. The scalar file read alone
is therefore 7 ns past the whole split, before any of the logic depth that
the unit runs show.

Revision 8ae971e, with the D take and APB changes, was placed the same way
(``make synth`` 23 minutes, 325,923 cells before repair, placement 54
minutes with 14.7 % of the global routing tiles overflowed). Its worst path
is the late DMA arrival in the data TCM. The read queue of the AXI port
selects the beat address (``axi_dt_addr``) through its queue flops and a
mux, which reaches the data TCM at 8.0 ns after 2.3 ns of fan-out buffers.
There the rewrite-slot and read-in-flight row compares, the late DMA grant
and the bank operations run to 24 ns, and the decision for the next cycle
ends at a grant flop at 35.6 ns (-20.52 ns). The next endpoints are the
other grant flops of the data TCM and the hold copies of the load-store
unit (-19.46 ns), which start at a hold copy and run through the E1
request. The report gives one path per endpoint, so the path of the
control redesign through the scalar file read, which ends at the same grant
flop, is not shown for this revision.

The worst path
~~~~~~~~~~~~~~

In the first run nearly every failing unit sat on one combinational chain
that starts at the E2 result register of the scalar unit and runs through six
units. The times are arrival times at the slow corner.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Arrival
     - Unit
     - Logic
   * - 3.7 ns
     - scalar
     - E2 result select of the scalar unit
   * - 8.9 ns
     - issue (``u_sfwd_e1``)
     - E1 forwarding of the base operand, tag compare and mux
   * - 12.4 ns
     - lsu (``u_agu``)
     - address generator, a ripple carry of nand3 stages
   * - 22.2 ns
     - lsu
     - word span, bank set, store-buffer overlap and request
   * - 24.0 ns
     - dtcm
     - whole-access bank grant
   * - 26.9 ns
     - lsu
     - ``ls_hold_e1``
   * - 31.6 ns
     - (buffers)
     - fan-out tree of the hold to every E1 register (4.7 ns)
   * - 36.4 ns
     - issue
     - ``iss_issue_r``, then a second fan-out tree (4.2 ns)
   * - 41.1 ns
     - scalar
     - ``sc_redirect_r`` (taken branch qualified by issue)
   * - 43.8 ns
     - fetch
     - redirect request and line address
   * - 46.2 ns
     - ptcm
     - line-bank arbitration, redirect above DMA
   * - 53.4 ns
     - axi
     - DMA read grant into the read burst counter

The taken-branch redirect was qualified by issue and issue by the E1 hold,
so the two paths that we expected to be long were one path. Two rounds of RTL
changes (DR-26 to DR-34 of ``doc/design_review.rst``) moved the address
generator, bank set and overlap into R, took the hold and the squash off the
redirect, had D register the branch targets and rows, and put two-beat
queues with registered grants between the AXI port and both TCMs. After
round 1 the worst path started at the triplicated store-buffer head pointer
and ran through the head's SECDED decode, the data TCM arbiter and
``ls_hold_e1`` (22.5 ns), then the hold fan-out, ``iss_issue_r`` and the D
take (34.2 ns) to the ripple decrement of the aligner's loop count
(41.8 ns). Round 2 was synthesized but not placed. The control paths of
that chain have since been moved onto flops, and the figures of the units
on this revision are those of the unit timing above.

Voted registers on the netlist
------------------------------

``make tmr-netlist`` checks the voted registers on the SG13G2 netlist of
``make synth`` in two steps.

- It takes ``ldsp_stbuf`` out of the netlist and runs the check of
  ``dv/unit/tmr`` on it with the PDK cell models in Icarus. A store whose
  valid or committed flag is cleared in any one copy must drain exactly once
  with its own bank, row and code, for all six cases. A cell-model flop keeps
  its state in a primitive, so the upset is applied by forcing the copy's
  output for one clock, which the voter and the next state see as a flipped
  flop.
- It flattens the whole core and checks every register named in
  ``dv/unit/tmr/ldsp_tmr_regs.txt``. Each row gives the instance path of an
  ``ldsp_tmr_reg`` in the core and its width, and every bit must have three
  distinct flops, one per copy, each driving the voter. A row that names no
  register, or a register whose copies were merged, fails the check. A third
  argument of ``dv/unit/tmr/run.sh`` takes another table.

The table holds the store-buffer pointers and flags for now. The voted hold
and squash copies and the replay and repair request flops are added to it
with their instance paths as they land.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Register (``dv/unit/tmr/ldsp_tmr_regs.txt``)
     - Width
     - Flops
   * - ``u_lsu.u_stbuf.u_tmr_ptr``
     - 12
     - 36
   * - ``u_lsu.u_stbuf.u_tmr_valid``
     - 8
     - 24
   * - ``u_lsu.u_stbuf.u_tmr_committed``
     - 8
     - 24

On the netlist of ``make synth`` of this revision both steps pass, with
84 distinct flops for the three registers of the table, and the run takes
2 minutes. A table with one name that is not in the netlist and one wrong
width fails and lists both rows. The check needs the PDK, so it runs outside
CI, while the generic-netlist check of ``dv/unit/tmr`` stays in CI.

Not done yet
------------

- Of the twenty unit runs of ``make pnr``, six have been run to the end.
  ``ldsp_axi``, ``ldsp_apb``, ``ldsp_sync``, ``ldsp_repair`` and
  ``ldsp_scrub`` meet every figure, and ``ldsp_inject`` is routed cleanly but
  misses setup by 2.16 ns at the slow corner. ``ldsp_errctl`` was stopped in
  detailed routing with 1,463 router violations left. The runs of
  ``ldsp_fetch``, ``ldsp_ptcm``, ``ldsp_decode``, ``ldsp_issue``,
  ``ldsp_scalar``, ``ldsp_srf``, ``ldsp_vrf``, ``ldsp_acc``, ``ldsp_vmac``,
  ``ldsp_valu``, ``ldsp_lsu``, ``ldsp_dtcm`` and ``ldsp_commit`` have not
  been made. The TCM runs have been taken to the power grid only
  (``ldsp_ptcm``), and their floorplans are not proven by a routed run. The
  reset synchronizer ``ldsp_reset_sync`` has no run of its own.
- The runs of ``ldsp_sync``, ``ldsp_repair``, ``ldsp_scrub``,
  ``ldsp_inject`` and ``ldsp_errctl`` were made on revision 90a10de, before
  the APB and D take changes and the new loop setup budget, and have not
  been repeated since.
- The whole core was placed on revision 8ae971e and misses by 20.52 ns
  after global placement. The changes after it (the late control word
  count, the uncorrected vector and accumulator reads) have not been
  placed.
- Fourteen of the twenty units still fail ``make unit-timing``, by up to
  5.57 ns (``ldsp_vrf``), although every flop-to-flop path meets the period. ``ldsp_apb``
  now meets every group. The late load-store path is 3.64 ns over its
  share in the load-store unit and 1.06 ns over it in the data TCM, and the
  decisions that leave a unit in the cycle of their inputs need RTL
  changes, not budgets.
