Loughor-DSP timing and area
===========================

The core is laid out with the stock OpenROAD flow scripts for IHP SG13G2 at one
64 MHz clock (15.625 ns). Both TCMs sit on the PDK's single-port SRAM macros
and every other bit of state is a flop. These notes hold the layout
configuration, the area of each unit, the timing measured after global
placement and the RTL changes that we propose for the paths that fail.

Flow configuration
------------------

``syn/config.mk`` and ``syn/ldsp_core.sdc`` drive the flow. The configuration
finds the RTL through ``rtl/ldsp_core.f`` from its own folder, so ``make pnr``
runs in ``$(BUILD)/pnr`` without copying anything into the repository.
``PNR_TARGET`` names the last flow target (``finish`` by default), and
``make pnr-place-timing`` reports setup and hold of the placed core.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - Front end
     - ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``
   * - Corners
     - ``slow`` (1.08 V, 125 C) and ``fast`` (1.32 V, -40 C, macros -55 C)
   * - Macros
     - 32 data macros (16 x ``1024x32`` and 16 x ``1024x8``), 6 program
       macros (4 x ``1024x64`` and 2 x ``1024x16``), placed by the macro
       placer with a 20 um halo
   * - Die and core
     - 4500 x 4500 um die, core 20 um inside it
   * - Macro power
     - ``VDD!`` and ``VDDARRAY!`` to ``VDD``, ``VSS!`` to ``VSS``, Metal5
       stripes over the Metal4 macro pins, joined to the TopMetal1 core grid
       (``syn/ldsp_pdn.tcl``)
   * - Placement
     - density 0.55, routability-driven, not timing-driven
   * - Repair margins
     - ``HOLD_SLACK_MARGIN = 0.2``, ``SETUP_SLACK_MARGIN = 0``

The flow's floorplan step normally runs a setup repair before placement. On
an unplaced netlist it would size cells against wire-load models, so we set
``REMOVE_ABC_BUFFERS`` instead. Global placement is not timing-driven, to keep
the first run of 270,000 cells short on a shared machine. We have not
measured what timing-driven placement would change.

Port constraints
~~~~~~~~~~~~~~~~

Every input except the clock has ``set_input_delay`` of 6.0 ns (max) and
0.5 ns (min), and every output has ``set_output_delay`` of 6.0 ns (max) and
0.5 ns (min), so the SoC fabric owns 40 % of the period on each side. The reset
is released synchronously and is timed as recovery and removal against the
same delays. There is one timing exception:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Exception
     - Reason
   * - ``set_false_path -from {irq_i[*] halt_i run_i}``
     - The interrupt, halt and run lines are asynchronous and enter only
       through the two-flop synchronizer ``ldsp_sync``.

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

Timing after global placement
-----------------------------

The whole core went through floorplan, macro placement, power grid, global
placement and the flow's repair step (stage ``3_4_place_resized``) in 72
minutes on this machine, with three threads and the netlist of ``make synth``
given to the flow::

    make pnr JOBS=3 PNR_NETLIST=$(BUILD)/synth/ldsp_core_syn.v \
      PNR_TARGET=$(BUILD)/pnr/results/ihp-sg13g2/ldsp_core/base/3_4_place_resized.odb
    make pnr-place-timing

The run was made in a build folder of its own with the same configuration,
so the two commands above are how it is repeated. The run that synthesizes with
the flow's own Yosys script was started 46 minutes earlier. Its synthesis
took 88 minutes, nearly all of it ABC mapping of the flat core, and gave
578,637 cells and 10.81 mm2 with the macros (its ``synth_stat.txt``), about
2.3 mm2 more standard cells than ``make synth``. It was in global placement
when these notes were written, so it has no timing figures here. The macro placer put the
38 macros along the four edges of the die. The power grid step reported 135
missing Metal1-to-TopMetal1 vias near the top edge, which we have not looked
into yet. Routability-driven placement ended with 14 % of
the global routing tiles overflowed (weighted congestion 1.12 on Metal2 to
Metal5), so routing will need more area or fewer wide buses across the die.

``make pnr-place-timing`` loads the repaired placement, estimates placement
parasitics and reports both corners. Setup is at the slow corner and hold at
the fast corner, before clock tree synthesis (ideal clock).

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Setup, slow
     - Hold, fast
   * - Worst slack
     - -38.29 ns
     - -0.35 ns
   * - Total negative slack
     - -251,079 ns
     - -1,790 ns
   * - Failing endpoints (clk group)
     - 21,603
     - 23,243
   * - Failing recovery checks of the reset
     - 150, worst -0.42 ns
     -
   * - Standard cells after repair
     - 314,027 (4.67 mm2)
     -

Hold is repaired only after clock tree synthesis in this flow, so the hold
figures only say that the 0.2 ns margin will cost buffers. The reset
recovery failures come from the unbuffered reset tree and the flow's clock and
reset buffering has not run yet.

The twenty worst setup endpoints all end in the read burst counter of the
AXI port (``u_axi/u_rd/u_burst``) at -38.29 ns to -38.06 ns, and every one
of them has the same start point and logic. The failing endpoints by unit:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Unit
     - Failing endpoints
     - Worst slack (ns)
   * - axi
     - 224
     - -38.29
   * - fetch
     - 323
     - -34.12
   * - ptcm (macro pins)
     - 84
     - -33.62
   * - issue
     - 2,009
     - -31.12
   * - decode
     - 229
     - -30.80
   * - lsu
     - 4,437
     - -26.81
   * - scalar
     - 159
     - -25.88
   * - valu
     - 513
     - -25.77
   * - vmac
     - 1,732
     - -24.18
   * - errctl
     - 446
     - -24.07
   * - dtcm (macro pins and arbiters)
     - 1,941
     - -19.33
   * - vrf
     - 4,992
     - -8.23
   * - srf
     - 1,248
     - -6.04
   * - acc
     - 2,674
     - -4.39
   * - commit
     - 592
     - -2.18

The paths out of both TCM macros meet timing (+1.33 ns from the data TCM
outputs, +5.02 ns from the program TCM outputs), as do the output ports
(+2.17 ns) and the inputs (+2.20 ns).

The worst path
~~~~~~~~~~~~~~

Nearly every failing unit sits on one combinational chain that starts at the
E2 result register of the scalar unit and runs through six units. The times
are arrival times at the slow corner.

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

The same chain ends at the program TCM macro address (-33.62 ns), enable
(-33.33 ns) and read enable (-33.38 ns) pins, at the loop counters of fetch
(-34.12 ns), at the E1 operand registers of issue that recapture forwarded
values during a hold (-31.12 ns), and, through the bank arbiters, at the
data TCM macro address (-17.87 ns) and data (-19.33 ns) pins. The E1 part
alone, from the scalar result register to ``ls_hold_e1``, takes 26.9 ns
against a budget of 15.3 ns, and the R-stage part from ``ls_hold_e1`` to the
program TCM address takes another 17 ns. Both paths that we expected to be
long are therefore one path, because the taken-branch redirect is
qualified by issue and issue by the E1 hold.

RTL changes for timing
~~~~~~~~~~~~~~~~~~~~~~

We made two rounds of RTL changes, each kept cycle for cycle within the
specification's figures (two-cycle taken branch, 12-cycle replay limit,
85 % MAC-slot use, DMA wait and throughput), and each reviewed as
DR-26 to DR-34 of ``doc/design_review.rst`` where the pipeline or an arbiter
changed.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Round
     - Path
     - Change
   * - 1
     - E1 hold (forward, AGU, overlap, arbiter)
     - The base and index of a load or store are read in R. The address
       generator, word span, bank set, rows, lanes and an overlap vector over
       the store-buffer entries are formed in R and registered into E1 with
       parity, so E1 arbitrates from flops. The post-modified pointer is
       forwarded to R from its E1 register. A base from the SB ALU in the
       bundle before now costs one stall (``doc/isa.rst``).
   * - 1
     - Redirect qualified by the hold
     - A taken transfer sends its redirect from R once its own operands are
       ready, whether or not E1 holds. A flag kept with the R bundle stops a
       second redirect. The E1 hold and the squash no longer reach the
       program TCM.
   * - 1
     - Branch target
     - D computes the target, loop-end and fall-through PCs and registers
       them into R under the D-to-R parity, so R only selects.
   * - 1
     - Program TCM grant to the AXI counters
     - Each AXI channel feeds its TCM port from a two-beat queue and retires
       a beat on a registered grant, for both TCMs, so no arbitration reaches
       a burst counter in its own cycle.
   * - 2
     - Branch compare to the macro address
     - D also registers the even-bank row of the target and the
       fall-through, JR and CALLR form both candidate rows in parallel, and
       the program TCM ranks the replay on the fetch flag alone. The 10-bit
       increment before the macro address pins is gone.
   * - 2
     - E1 field parity
     - The post-modified pointer is checked by a complemented copy instead
       of sitting in the E1 parity tree behind the pointer adder.

After round 1 the worst path no longer runs through the address generator,
the redirect or the AXI counters. It starts at the triplicated store-buffer
head pointer and runs through the entry select, the SECDED decode of the
head's address and mask word, its bank set, the data TCM arbiter, the core
grant and ``ls_hold_e1`` (22.5 ns), then the hold fan-out, ``iss_issue_r``,
the D take (34.2 ns), the aligner step and the ripple decrement of the
aligner's loop count (41.8 ns). Round 2 did not touch that path.

The changes we see for the next round, none of them made yet:

- Register the corrected address, masks and bank set of the store-buffer
  head when the head changes, with their own check bits, so a drain
  requests its banks from flops.
- Decouple the D take from this cycle's issue with a one-entry buffer
  between D and R, so ``ls_hold_e1`` ends at R.
- Keep the decremented loop counts in registers so that a step only
  selects.
- Buffer or duplicate the hold per consuming unit (about 3,000 E1 enables).

Timing after the changes
~~~~~~~~~~~~~~~~~~~~~~~~

Round 1 was synthesized with ``make synth`` and placed and timed with the
same two commands as the first run, in a build folder of its own, on an
integration revision that also carried the smaller load correction that we
later withdrew (above). The run took 2 hours on the shared machine. Round 2
was started the same way but stopped after synthesis, because it could not
finish in the time left, so its only figures are the unit syntheses of the
changed modules in the table below.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure (slow corner, placement parasitics)
     - Before
     - Round 1
   * - Worst setup slack
     - -38.29 ns
     - -26.68 ns
   * - Total negative slack
     - -251,079 ns
     - -293,991 ns
   * - Failing endpoints (clk group)
     - 21,603
     - 22,478
   * - Worst reset recovery slack
     - -0.42 ns
     - -1.27 ns
   * - Worst hold slack, fast corner, before clock tree
     - -0.35 ns
     - -0.21 ns
   * - Cells after repair, macros included
     - 314,027
     - 383,849

The worst slack moved up by 11.6 ns in round 1, but the total got worse,
because every unit's E1 registers still wait for the hold and the design
grew. Worst setup slack per unit after round 1:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Unit
     - Failing endpoints
     - Worst slack (ns)
   * - fetch
     - 494
     - -26.68
   * - issue
     - 1,929
     - -25.99
   * - errctl
     - 583
     - -25.52
   * - decode
     - 255
     - -22.55
   * - dtcm
     - 1,979
     - -22.47
   * - scrub
     - 90
     - -21.50
   * - lsu
     - 4,541
     - -20.17
   * - ptcm
     - 183
     - -19.63
   * - vmac
     - 1,695
     - -19.05
   * - valu
     - 515
     - -17.64
   * - scalar
     - 169
     - -17.21
   * - axi
     - 6
     - -16.72
   * - vrf
     - 4,992
     - -14.94
   * - srf
     - 1,248
     - -11.25
   * - acc
     - 3,008
     - -10.94
   * - commit
     - 748
     - -9.64

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Round 2 path, unit synthesis with ``abc -D 15625``, no placement
     - Before
     - After
   * - ``fe_redirect_f1`` to the program TCM macro address
     - 4.05 ns
     - 1.54 ns
   * - D syllable to the R target (``sc_target_r``)
     - 5.81 ns
     - 3.61 ns
   * - Load-store unit inputs to the E1 field parity flop
     - 9.09 ns
     - 6.96 ns

These unit figures have no wires and inputs at time zero, so they only rank
the changes.

Store-buffer flag triplication on the netlist
---------------------------------------------

``make tmr-netlist`` takes ``ldsp_stbuf`` out of the SG13G2 netlist of
``make synth`` and runs the check of ``dv/unit/tmr`` on it with the PDK cell
models in Icarus. On the netlist of this revision it passed:

- each of the 12 pointer bits and the 8 valid and 8 committed flags has
  three distinct ``sg13g2_dfrbpq_1`` flops, one per copy, each driving the
  voter, 84 flops in all,
- a store whose valid or committed flag is cleared in any one copy drains
  exactly once with its own bank, row and code, for all six cases.

A cell-model flop keeps its state in a primitive, so the upset is applied by
forcing the copy's output for one clock, which the voter and the next state
see as a flipped flop. Forcing two copies of the valid flag makes the check
fail, as it must. The check needs the PDK, so it runs outside CI, while the
generic-netlist check of ``dv/unit/tmr`` stays in CI.

Not done yet
------------

- Clock tree synthesis, routing and the fast-corner hold repair have not
  been run. ``make pnr`` goes on to them but has not been run past
  placement.
- The run with the flow's own synthesis has not reached placement.
- Timing is not closed after two rounds of RTL changes. The changes listed
  for a next round above are not made.
