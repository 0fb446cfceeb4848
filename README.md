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
          |  banks    |  | 1024 x 39 |            |  checks, traps, irq,  |
          +-----+-----+  +-----+-----+            |  committed PC, loops  |
                |              ^  |               +-----------+-----------+
                v              |  v                           ^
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
  forwarding by producer identity, and E1 holds that keep forwarded operands.
- Scalar ALU, multiply, branches, calls, loop setup, control-register moves,
  traps, return from trap and halt.
- Load-store of bytes, halves, words and 256-bit vectors at any even address in
  one access over eight or nine banks, with linear, circular and bit-reversed
  post-modify through two address generators.
- A store buffer of eight entries with SECDED on data, address and masks and
  triplicated, voted flags, drained in order after commit, with ECC
  read-modify-write and the poison code for partial words.
- The vector MAC (real and complex operations, conjugate and broadcast forms,
  saturating 40-bit accumulate, read-out with shift, convergent rounding and
  saturation) and the vector ALU (arithmetic, shifts, compares, select,
  reductions, shuffle, broadcast, lane moves).
- SECDED detection on every register-file, accumulator, program and data read.
  An error traps precisely and is logged with array, address, syndrome, slot
  and PC. The committed PC, loop and control registers are SECDED code words,
  and the commit stage checks every bundle's PC against the successor derived
  from committed state.
- Eight level interrupts, halt and run control, the trap-during-trap-entry
  fatal halt.
- A 64-bit AXI4 slave into both TCMs (INCR, WRAP, FIXED, narrow and unaligned
  beats, strobes, DECERR and SLVERR), and an APB register port with the error
  log, trap record, error counters and performance counters.
- A background scrubber that walks both TCMs, and error-injection registers
  that flip chosen bits of a stored word or a pipeline parity bit.

Replay and repair of correctable errors are not built yet, and the scrubber and
injection reach only part of their targets (see the known issues). Until replay
exists, a correctable error traps like an uncorrectable one. `doc/known_issues.rst` lists these and every failing test
and missed target.

## Running

The test command (CI runs it through `.ci/run`):

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the shipped build), the unit
testbenches and top-level tests of `make test`, `make elab` (Yosys reads the
whole design and stops on latches, loops and bad nets) and the joined mutants
of `make mutants`, and ends with a line `N passed, N failed`. The tools are
Verilator 5.052, slang, Yosys with `read_slang`, eqy, Icarus Verilog, rsync,
ccache and Python 3 with NumPy. `.ci/run` installs the Debian packages of any
that are missing.

Outside CI: `make model` runs the Murphi models with rumur, and `make synth`
synthesizes the core to SG13G2 cells with Yosys and times it at the slow corner
with OpenSTA.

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
| Longest DMA beat wait under continuous unaligned vector traffic | at most 16 cycles | 5 cycles (`dma_wait`) | `make test` |
| DMA throughput under the same traffic | at least 128 MB/s | 350.5 MB/s (`dma_wait`) | `make test` |
| Taken-branch penalty at every target offset | 2 cycles | 2 cycles (`scalar_branch_penalty`) | `make test` |
| Added cost of one correctable error | at most 12 cycles | not measured, replay is not built | none |
| Upset campaign, 10,000 single-bit upsets | 99.5 % corrected and logged, the rest trapped | not run | none |
| Lint, Verilator `-Wall` and slang | clean | clean | `make lint` |
| Latches, loops, undriven or multiply driven nets | none | none | `make elab` |
| One-line RTL mutants killed | every joined row, at most two waived | in this landing 15 of the 30 rows that are run were killed and 1 proved equivalent with eqy, 3 failed on the 900 s build limit and 11 were not run, 2 waived (test plan, Mutants) | `make mutants` |
| Murphi, bank-word protocol | no error within five minutes | 876,617 states, no error, under 10 s | `make model` |
| Murphi, pipeline | no error within five minutes | 5,364,084 states, no error, about 110 s | `make model` |
| Standard cells after synthesis (SRAM macros excluded) | none set | 275,222 cells, 4.0 mm2 | `make synth` |
| Setup slack at the slow corner, 64 MHz | not negative | not closed, see known issues | `make synth` |

`make ci` took 26 minutes through `.ci/run` on a clean clone on this 8-core machine, against an aim of ten
minutes. Most of it is the mutant builds of the large MAC testbench and of the
top-level testbench. The mutant copies now share one ccache folder, and a
vector or AXI mutant of `make mutants` built and ran in 10 to 16 s from it,
against 283 s and 193 s for a cold build of its testbench on the same loaded
machine.
