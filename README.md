# Loughor-DSP

Loughor-DSP is a four-slot VLIW vector DSP core for a radiation-tolerant
transceiver SoC on IHP SG13G2 at 64 MHz. It issues one bundle of up to four
32-bit syllables per cycle (scalar/branch, load-store, vector MAC, vector ALU)
over 256-bit vectors, with sixteen 16 x 16 multiply-accumulates per cycle into
40-bit accumulators. It has 32 KiB of program and 64 KiB of data tightly
coupled memory, SECDED on every storage array, parity on the decoded bundle
and PC pipeline registers, and one commit stage where a bundle commits whole or
not at all. The RTL is Verilog-2005 under `rtl/`.

```
            AXI4 64-bit slave (DMA)                  APB slave   irq[7:0] halt run
                 |            |                          |            |
                 v            v                          v            v
          +-----------+  +-----------+            +-----------------------+
          | ldsp_ptcm |  | ldsp_dtcm |            | ldsp_apb  ldsp_errctl |
          | 2 x line  |  | 16 banks  |<-- drain --+ ldsp_commit (C)       |
          |  banks    |  | 1024 x 39 |            |  checks, replay,      |
          +-----+-----+  +-----+-----+            |  traps, irq, loops    |
             ^  |           ^  ^  |               +-----------+-----------+
             |  |  repair,  |  |  |  ldsp_repair  ldsp_scrub  ^
             +--|--inject,--+  |  |  ldsp_inject              |
                |  scrub       |  |                           |
                v              |  v                           |
   F1/F2  +------------+   +---+-----------+                  |
          | ldsp_fetch |   | ldsp_lsu      |  E1 E2 E3        |
          | buffer of  |   | AGU, store    +------------------+
          | 4 lines,   |   | buffer, align |                  |
          | aligner,   |   +---------------+                  |
          | loop counts|   +---------------+                  |
          +-----+------+   | ldsp_scalar   +------------------+
                |          +---------------+                  |
   D      +-----v------+   +---------------+                  |
          | ldsp_decode|   | ldsp_vmac     +------------------+
          +-----+------+   | ldsp_acc      |                  |
                |          +---------------+                  |
   R      +-----v------+   +---------------+                  |
          | ldsp_issue +-->| ldsp_valu     +------------------+
          | scoreboard |   +---------------+
          | forwarding |   ldsp_srf (32 x 39)  ldsp_vrf (16 x 8 x 39)
          +------------+
```

## Features

What is in the RTL and exercised by the tests today:

- Bundles of one to four syllables, any slot order, with every legality rule of
  `doc/isa.rst` and the illegal-bundle exception.
- Fetch from even and odd program TCM line banks, a four-line fetch buffer and
  an aligner that extracts bundles across line boundaries at one bundle per
  cycle. A taken branch costs two cycles at every target offset.
- Two levels of zero-overhead hardware loops, with fetch, aligner, issue and
  committed counts and their reload rules.
- A per-register scoreboard over the scalar, vector and accumulator files,
  forwarding by producer identity from stage registers, and E1 holds that
  keep forwarded operands.
- Pipeline control from flops: the data TCM decides its bank grants a cycle
  ahead and the E1 hold is registered, the store-buffer head is registered
  with its own check bits, a one-bundle buffer between D and R keeps the
  issue decision away from the front end, and the squash, restart PC and
  replay request leave C from flops. Every unit takes its own voted copy of
  the hold and the squash, and stage valid bits sit inside their stage
  parity.
- Scalar ALU, multiply, branches, calls, loop setup, control-register moves,
  traps, return from trap and halt.
- Load-store of bytes, halves, words and 256-bit vectors at any even address in
  one access over eight or nine banks, with linear, circular and bit-reversed
  post-modify through two address generators.
- A store buffer of eight entries with SECDED on data, address and masks and
  triplicated, voted flags, drained in order after commit, with every word
  corrected on its way to the bank, ECC read-modify-write and the poison code
  for partial words.
- The vector MAC (real and complex operations, conjugate and broadcast forms,
  saturating 40-bit accumulate, read-out with shift, convergent rounding and
  saturation) and the vector ALU (arithmetic, shifts, compares, select,
  reductions, shuffle, broadcast, lane moves).
- SECDED on every storage array and parity on the decoded bundle and PC
  pipeline registers. A correctable error on any read of a bundle is logged,
  the word is repaired by an atomic re-read, correct and write, and the bundle
  replays from its own PC with no software involvement. An uncorrectable error
  traps precisely with the error log and trap record. A parity or PC mismatch
  refetches from the committed PC.
- A correctable word found by a DMA read is returned corrected and rewritten.
  A background scrubber walks both TCMs at a rate set over APB, rewrites
  correctable words and leaves poisoned ones alone.
- Error-injection registers that flip one or two chosen bits of a stored word
  in any array, or a pipeline parity bit at a chosen stage and slot.
- Eight level interrupts, halt and run control, the trap-during-trap-entry
  fatal halt.
- A core reset that two flops take from `rst_n`, so every flop and every SRAM
  macro input changes only just after a clock edge, while the AXI and APB
  ports close as soon as `rst_n` falls.
- A 64-bit AXI4 slave into both TCMs (INCR, WRAP, FIXED, narrow and unaligned
  beats, strobes, DECERR and SLVERR), and an APB register port with every
  register of `doc/interface.rst`.

Timing at 64 MHz is not closed. The control paths now leave flops, but the
paths that cross a unit in one cycle still miss their unit budgets, and the
placed core misses by 20.52 ns on the late DMA arrival in the data TCM. `doc/known_issues.rst` lists this and
every failing test and weakness found.

## Running

The test command (CI runs it through `.ci/run`):

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the shipped build), the unit
testbenches and top-level tests of `make test`, `make elab` (Yosys reads the
whole design and stops on latches, loops, bad nets and on any flop that
`rst_n` resets without passing a flop and that reaches an SRAM macro input), `make coverage` (line,
branch and cover-point coverage of `rtl/` over the same tests, report in
`build/coverage/report.txt`), `make formal` (the SymbiYosys proofs of
`formal/proofs.list`) and the joined mutants of `make mutants`, prints the time
of each step and ends with a line `N passed, N failed`. In CI every test runs
once with coverage instrumentation, and the coverage step only merges the data
of those runs. The top-level testbench builds and the proofs run beside lint,
elaboration and the unit tests, and the mutants run beside the top-level tests
as soon as that testbench is built. Every simulation and mutant build holds
one token of a pipe that has one token per core, and the proofs hold two, so
the steps share the machine without oversubscribing it. The mutant copies take the unchanged
objects of the test builds from the object cache (ccache, bounded to 1 GB), and
every object folder and mutant copy is deleted once its runs are done, keeping
only the logs. `make ci` stops at once when less than 4 GB is free under the
build folder, and prints the free space at the start and the peak size of the
build folder with the step times. The tools are
Verilator 5.052 with `verilator_coverage`, lcov, slang, Yosys with
`read_slang`, SymbiYosys with yices and ABC, eqy, Icarus Verilog, rsync,
ccache and Python 3 with NumPy. `.ci/run` installs the Debian packages of any
that are missing. SymbiYosys has no Debian package, so `.ci/run` stops when it
is not on the path.

Outside CI: `make model` runs the Murphi models with rumur, `make synth`
synthesizes the core to SG13G2 cells with Yosys and prints the area of each
unit, `make tmr-netlist` checks the store-buffer flag triplication on that
netlist, `make gate-sim` starts that netlist from X in Icarus and runs the
three kernel tests on it in Verilator (`GATE_TESTS` picks among them),
`make unit-timing UNIT=<module>` times one module at the slow corner against
the unit port budgets, and `make pnr` lays the core out unit by unit with the
OpenROAD flow (`syn/config.mk`) in `$(BUILD)/pnr`, with `make pnr-report`
reading the figures of each run and `make pnr-place-timing` reporting timing
of the whole core after placement.
`doc/timing.rst` holds the results. `make campaign RUNS=N` runs N single-bit
upsets on fixed seeds, one per run, and prints the outcome of each class per
array.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, include files in `rtl/include/`, file list `rtl/ldsp_core.f` |
| `include/` | C register header for software |
| `dv/` | testbench, bus-functional models, reference model, bound checkers, tests, unit testbenches, mutants |
| `doc/` | ISA, interface, microarchitecture, test plan, design review, known issues |
| `model/` | Murphi models of the bank-word protocol and of the pipeline |
| `syn/` | elaboration and synthesis scripts, SDC, macro port lists |

## Measured results

Every figure below was measured on this repository by the make target named
with it. Targets are the specification's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| MAC slot busy, 32-tap complex FIR over 512 samples, steady state | at least 85 % | 100.0 % (`kernel_fir`) | `make test` |
| Longest DMA beat wait under continuous unaligned vector traffic | at most 16 cycles | 13 cycles at the AXI handshakes (`dma_wait`), 4 cycles at the data TCM port and 2 at the program TCM port (`ptdma_throughput`), 10 at the program TCM port in a replay storm (`ptdma_replay_storm`) | `make test` |
| DMA throughput under the same traffic | at least 128 MB/s | 260.2 MB/s (`dma_wait`), per TCM and direction 260.2 to 361.1 MB/s (`ptdma_throughput`) | `make test` |
| Taken-branch penalty at every target offset | 2 cycles | 2 cycles (`scalar_branch_penalty`) | `make test` |
| Added cost of one correctable error | at most 12 cycles | 9 cycles on every kind of read, 10 under partial DMA writes to the program TCM (`replay_*`), up to 11 under DMA beats and a scrubber fix on the bank of a data TCM load or of its base register (`dr2_dtcm_repair_dma`, `bounds_dtcm_replay_traffic`, whose longest DMA beat wait is 10 cycles) | `make test` |
| Upset campaign, 10,000 single-bit upsets | 99.5 % corrected and logged, the rest trapped | Not yet run in full on the current RTL. Seeds 1 to 7,500 on the control redesign (revision deb6216, before the mends of the front end, the error ranking, the arbiters and the reset): all 203 upsets that the program read ended corrected, logged and identical to the model (100 %), the closing scrubber pass or DMA read corrected and logged 7,168 more, 128 were overwritten before any read and 1 was outvoted. None trapped, silent, hung or with a log that differs. Seeds 1 to 10,000 last ran on the RTL before the reset fixes and the control redesign, with 277 of 277 read upsets corrected (`doc/test_plan.rst`) | `make campaign RUNS=10000` |
| Lint, Verilator `-Wall` and slang | clean | clean | `make lint` |
| Latches, loops, undriven or multiply driven nets | none | none | `make elab` |
| Flops reset from `rst_n` without passing a flop, in the input cone of an SRAM macro | none | none (458 before the core reset came from a two-flop copy of `rst_n`) | `make elab` |
| One-line RTL mutants killed | every joined row, at most two waived | 30 rows run (15 control, 15 data) and 2 waived: 28 killed by their named tests and 2 proved equivalent, row 2 with eqy and row 37 (a reset value of the E1 bank set) by a SymbiYosys induction step from the states that reset leads to, with the base argued. Rows 10 and 06 left the table when their lines were rewritten, and rows 38 and 39 were drawn in their places. Row 39 was drawn again when its line left the APB slave (`doc/test_plan.rst`) | `make mutants` (in `make ci`) |
| RTL lines hit under `rtl/`, top-level and unit tests | at least 90 % | 100.0 % of 2,162, in the CI run of commit d06beb8 | `make coverage` (in `make ci`) |
| RTL branches hit under `rtl/` | at least 90 % | 97.2 % of 5,135, in the same run | `make coverage` (in `make ci`) |
| Test-plan cover-point bins hit | every bin hit or waived with its reason | 528 of 529 hit. `cg_dtcm_arbiter.cp_core_hold` (a core E1 access on a bank held by a read-modify-write) is waived, because the bank decision a cycle ahead keeps the core off a held bank | `make coverage` (in `make ci`) |
| Data TCM arbiter: one grant per bank, whole core and drain grants, held bank kept, no DMA beat refused more than 16 times, a replayed access on its kept banks never refused three times in a row | proved | unbounded proof without upsets and so without replays (224 s alone), bounded proof to depth 22 with replays, repairs, injections and correctable reads, both covers reached (a 3-cycle wait, a replayed access granted at its third request) | `make formal` |
| Program TCM arbiter: the same for both line banks, and an overdue DMA beat served ahead of repair clients and injections | proved | unbounded proof without upsets (longest wait reached 2 cycles), bounded proof to depth 32 with replays, repairs, injections and correctable reads | `make formal` |
| Commit atomicity | proved | unbounded proof | `make formal` |
| Replay progress: commit or trap within 20 cycles besides E1 holds, two replays at most | proved | unbounded proof, given the pipeline's return 9 cycles after the squash | `make formal` |
| Murphi, bank-word protocol | no error within five minutes | 7,777,914 states, no error, 116 s | `make model` |
| Murphi, pipeline | no error within five minutes | 3,540,051 states, no error, 76 s | `make model` |
| Standard cells after synthesis (SRAM macros excluded) | none set | 328,368 cells, 4.97 mm2 (325,218 cells and 4.90 mm2 before the control redesign) | `make synth` |
| Setup slack at the slow corner, 64 MHz, after global placement | not negative | -20.52 ns, TNS -177,828 ns, on revision 8ae971e, against -20.16 ns on the control redesign (revision 90a10de), -26.68 ns after the first round of timing changes and -38.29 ns at first (`doc/timing.rst`) | `make pnr-place-timing` |
| Unit timing of the twenty units, slow corner, no wires, unit port budgets | no negative slack | every flop-to-flop path meets, with 3.19 ns of slack or more; paths that cross a unit in one cycle still fail in fourteen units (`ldsp_apb` now meets every budget), worst -5.57 ns in `ldsp_vrf` (`doc/timing.rst`) | `make unit-timing` |
| Unit layout, every net routed, no DRC violation, no negative setup or hold slack at both corners | every unit | `ldsp_axi`: 0 unrouted nets, 0 DRC violations, setup +1.06 ns slow and +3.25 ns fast, hold +0.40 ns slow and +0.02 ns fast, with 6.0 ns on the AXI ports instead of the 6.25 ns of the core port budget. `ldsp_apb`, `ldsp_sync`, `ldsp_repair` and `ldsp_scrub` also meet every figure. `ldsp_inject` is routed clean but misses setup by 2.16 ns, `ldsp_errctl` was stopped in detailed routing, and the other 13 unit runs were not made (`doc/timing.rst`) | `make pnr`, `make pnr-report` |
| Control outputs after reset from X, SG13G2 netlist in Icarus | every control output known | every control output known from the first cycle after reset through 400 idle cycles, on the netlist of the redesigned core | `make gate-sim` |
| One top-level test on the SG13G2 netlist | passes | `kernel_dot` passes on the flattened netlist in Verilator in 21,421 cycles, the same count as the same harness on the RTL, with the data TCM read over AXI and compared against NumPy and the model. `kernel_fir` and `kernel_fft` passed on the netlist of the revision before the reset fixes. Not rerun after the control redesign | `make gate-sim` |
| Voted registers on the SG13G2 netlist | three flops per bit, one upset masked | each of the 20 voted registers of `dv/unit/tmr/ldsp_tmr_regs.txt` (store-buffer pointers and flags, 6 hold copies, 8 squash copies, the replay and repair requests) is three distinct flops per bit. The store-buffer flags, 84 flops, mask all six upsets in simulation of the netlist | `make tmr-netlist` |
| One upset in one flop of a voted hold or squash copy, a replay or repair request, or a stage valid bit | ends identical to the model | every flop of the 8 squash copies and the replay and repair requests both ways (`tmr_squash_copies`, `tmr_replay_repair`), every flop of the 6 hold copies (`tmr_hold_copies`), 10 stage valid bits in a bubble and in a bundle, each caught as a parity error and refetched (`tmr_valid_bits`) | `make test` |

`make ci` through `.ci/run`, on a clean clone of commit d06beb8 with an empty
home folder and `JOBS=8` on this 8-core machine, passed in 1,816 s (30.3 min):
391 checks passed, none failed and no test is listed as a known failure. The
unbounded data TCM proof ran first in 191 s beside the testbench build, the
instrumented top-level tests took 1,163 s beside 1,121 s of mutants (28
killed, 2 equivalent, 2 waived), the other eight proofs 309 s, coverage gave
100.0 % of 2,162 lines and 97.2 % of 5,135 branches with 528 of 529 bins hit
and the one waived, and the build folder peaked at 2,248 MB. The commits
after it change only documents.
