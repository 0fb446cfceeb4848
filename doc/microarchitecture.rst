Loughor-DSP microarchitecture
=============================

The core is an in-order eight-stage pipeline that issues one bundle per cycle.
No architectural state changes before the commit stage (C) has resolved every
check on a bundle, and every stored value carries SECDED or parity. These
notes describe how the units meet the instruction set and interface
specifications.

Pipeline
--------

::

                 redirect (taken branch, loop setup) from R
        +---------------------------------------------------------+
        |                                                         |
        v                                                         |
   +---------+   +---------+   +---------+   +---------+          |
   |   F1    |-->|   F2    |-->|    D    |-->|    R    |----------+
   | next PC |   | fetch   |   | align   |   | issue   |
   | PTCM    |   | buffer  |   | decode  |   | srf vrf |
   | request |   | 4 lines |   | ECC det |   | forward |
   +---------+   +---------+   +---------+   +---------+
        ^             ^                           |
        |             | line data                 v
        |        +---------+              +---------------+   +-----------+
        |        |  PTCM   |<----AXI----->|  E1  E2  E3   |-->|     C     |
        |        | 2 banks |              | SB  LS  VM VA |   | checks,   |
        |        +---------+              +---------------+   | commit    |
        |                                   |    ^            +-----------+
        |                                   v    |                  |
        |                            +---------------+              |
        |                            | store buffer  |   drain      |
        |                            | DTCM 16 banks |<-------------+
        |                            +---------------+              |
        |            squash, restart PC, committed loop state       |
        +-----------------------------------------------------------+

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - F1
     - next fetch PC, program TCM request and arbitration (one line, or the
       target line and the next after a redirect)
   * - F2
     - program TCM data with check bits captured into the fetch buffer
   * - D
     - bundle extraction at the aligner PC, SECDED detection on the fetched
       words, decode, legality, parity over the decoded bundle and PC
   * - R
     - scoreboard, whole-bundle issue, register reads with detection,
       forwarding, branch and loop-setup resolution
   * - E1
     - scalar ALU, AGU, vector ALU first stage, MAC operand select and partial
       products, data TCM address and bank request
   * - E2
     - MAC products and accumulator read, vector ALU second stage, bank data
       with detection
   * - E3
     - accumulate and read-out, load alignment
   * - C
     - every check resolves, then the bundle commits whole or not at all

Each stage register is named by its stage suffix (``_f1`` to ``_c``), so
``x_r`` is the D to R register that is valid during R. Issue gives every
bundle a 3-bit tag that travels with it to C.

Advance and hold
----------------

There are two stall points. Issue stalls in R (``iss_stall_r``) when a source
is not ready, and the load-store unit holds E1 (``ls_hold_e1``). The stages
advance as follows:

* E1 loads from R when E1 is not held, and gets a bubble when R is empty or
  stalled.
* E2 loads from E1 when E1 is not held, and otherwise gets a bubble.
* E3 and C always load.
* A squash from C (``cm_squash``, one cycle) empties every stage from F1 to
  E3, discards store-buffer entries not yet committed, clears the scoreboard,
  and restarts fetch at ``cm_restart_pc`` with the committed loop state.

E1 holds when a memory access in it:

* does not have all its banks granted,
* overlaps an older store-buffer entry that has not drained, or
* is a store that finds no free store-buffer entry.

An access that holds for an overlap or a full buffer requests no banks until
that reason clears. The address and bank set are latched in the first E1
cycle, so a hold never recomputes them.

Forwarding by producer identity
-------------------------------

A hold opens bubbles between a producer and its consumer, so the distance
between them in stages says nothing about where the value is. The scoreboard
therefore keeps, for every scalar, vector and accumulator register, the tag
of the youngest in-flight producer. At every consuming point and in every
cycle, forwarding picks the stage register whose tag and write port match
that producer, or the register file when no producer is in flight.

* R consumers (branch operands, JR and CALLR target, LOOP count) see
  ``iss_sop_r``.
* E1 operand registers recapture every forwarded or committed value for their
  sources while E1 holds, so a value survives the hold even when its
  producer commits during it.
* The E2 accumulator read takes the value from the C register when the
  producer's tag sits in C, and from the file otherwise.
* The E3 accumulate and read-out take the C-register value when the producer
  is in C at that time, and the value captured in E2 otherwise. This is why
  a MAC chain on one accumulator never stalls.

A register read whose value a forward replaced raises no error and logs
nothing, because the bad value is never used.

Register availability and the resulting stalls are listed with the
instruction set.

Store buffer
------------

Stores enter an eight-entry buffer in E1 as code words with byte masks. Four
entries cover stores between E1 and C and the rest hold committed stores
waiting to drain. An entry is marked committed when its bundle commits and is
discarded on a squash.

* The address and masks of each entry carry their own SECDED code and are
  corrected at drain. An entry whose address syndrome is not zero counts as
  overlapping every access, so a flipped address bit cannot let a younger
  load miss it.
* The valid and committed flags and the buffer pointers are triplicated and
  voted. The three copies sit in a kept wrapper (``ldsp_tmr_reg``) so that
  synthesis cannot merge them.
* Committed entries drain in order, and each entry drains in one grant of
  all its banks. Full words are written directly. A partial word is read,
  corrected, merged with the new bytes, re-encoded and written while the bank
  is held. An uncorrectable read there writes poison.

There is no store-to-load forwarding. A load or sub-word store that overlaps
an older entry holds in E1 until that entry has drained. A sub-word store also
reads its partial words in E1 exactly as a load does, so an uncorrectable
target word traps the store precisely.

Bank and port arbitration
-------------------------

Each data TCM bank grants one requester per cycle:

#. a read-modify-write already holding the bank,
#. a repair sequence,
#. a DMA beat that lost the bank in the previous cycle,
#. the store drain when the buffer is full or its oldest committed entry has
   waited eight cycles,
#. the core access in E1,
#. a DMA beat,
#. the store drain,
#. the scrubber.

The core access and the drain are granted whole or not at all. A DMA beat
therefore loses a bank at most once to the core or the drain.

Each program TCM bank (even and odd lines) grants:

#. a read-modify-write already holding the bank,
#. the redirect fetch of a replay,
#. a repair sequence, which starts only after the replay's redirect fetch has
   been granted,
#. a DMA beat that lost twice,
#. a redirect fetch,
#. a DMA beat that lost once,
#. a sequential fetch,
#. a DMA beat,
#. the scrubber.

The replay's fetch ranks above the repair because a repair first would push a
replay past its cycle budget. DMA and the scrubber stay off the program TCM
from the start of a replay until the replayed bundle's lines are in. An
injection ranks directly below the repair on both TCMs. A redirect fetch that
has waited three cycles ranks directly below the injection, so a stream of
partial DMA writes cannot hold it off.

Fetch and loop counts
---------------------

A sequential fetch reads one 128-bit line. A redirect reads the target line
and the next one in the same cycle from the even and odd banks, so a bundle
that crosses a line costs nothing extra. The fetch buffer holds four lines
with their check bits, and the aligner extracts the bundle at its PC across
a line boundary. If the aligner's PC is neither in the buffer nor in flight,
fetch restarts at the aligner's PC, so fetch can never hang.

Four copies of each loop count exist, because fetch runs ahead of the
pipeline:

* Fetch keeps a count. When it fetches the line that holds the loop end with
  more iterations left, it redirects to the loop start next. It does this
  only when its own path entered that line at or before the loop-end bundle.
  A branch into the loop-end line past the end bundle must not loop back,
  because the aligner never will.
* The aligner keeps a second count and steps from the end of the loop-end
  bundle to the start bundle. It marks the bundle with ``fe_lpback_d`` and
  ``fe_lpend_d``.
* R keeps a third count, updated when a loop-end bundle issues without a
  taken transfer. A redirect from R reloads the fetch and aligner counts from
  it, because fetch may already have counted several iterations that the
  redirect discards. Reloading from the committed count would be wrong here,
  because an older loop-end bundle may still be in flight.
* C holds the committed count, updated when the loop-end bundle commits. A
  squash reloads the other three from it.

The committed PC and the control registers (loops, AGU, trap state) are held
as SECDED code words, logged as array CTRL. C also checks that every bundle's
PC equals the successor derived from committed state: the end of the last
committed bundle, its taken transfer and the committed loop registers. A
mismatch is handled like a parity error. An upset in the fetch PC or in a
front-end count therefore causes a refetch rather than an early loop exit.

Commit checks
-------------

Every bundle reaches C with its fetch, operand and data-read error flags,
its exception flags and the parity of its pipeline copies. C resolves them in
one cycle, in this order:

#. parity mismatch or PC check failure: squash and refetch from the
   committed PC, logged as PIPE or CTRL with source CHECK,
#. ECC error in a fetched word (the first failing word decides),
#. ECC error in an operand read, then in a data read,
#. illegal bundle, address exception, TRAP,
#. halt request, then enabled interrupt, taken before the bundle,
#. commit of every register, accumulator, control-register and loop update,
   the store-buffer entries and the committed PC.

A correctable error in a fetched word or an operand read makes C ignore the
bundle's data-read errors and any error in a later fetched word. Those are
secondary errors: a corrected address register or an earlier fetched word may
have sent the access to an address that was never meant to be read.

Replay and repair
-----------------

A correctable error is handled without software by squashing the bundle,
repairing the word and fetching the bundle again.

* Cycle t: C finds that the first-ranked error of the bundle is correctable
  (``cm_replay``). The bundle and all younger ones are squashed, fetch
  restarts at the bundle's PC (the committed PC), the event is logged without
  a trap record, REPLAYS counts, and interrupts and halt requests are held.
  C hands the logged word (array and location) to the repair sequencer
  (``ldsp_repair``).
* Cycle t + 1: the replay's redirect fetch reads the bundle's line and the
  next one at the second rank of the program TCM arbiter.
* Register files (t + 1): the pipeline is empty, so the sequencer re-reads
  the word through the file's own repair port, and the file writes the
  corrected code word at the end of that cycle if the re-read is still
  correctable. The replayed bundle reads the file in R at t + 4.
* Data TCM (from t + 1): the sequencer requests a repair at the second rank
  of the bank arbiter. The bank reads the word, holds itself, and two cycles
  after the grant writes the corrected word if the read was correctable. A
  load of the replayed bundle reaches E1 at t + 5 and holds while the bank
  is held, so it always reads the repaired word.
* Program TCM (from t + 1): the repair of a fetched word ranks below the
  replay's redirect fetch and starts once that fetch has been granted. The
  fetch unit keeps the raw and the corrected code word of the last fetched
  word that D found correctable, with its address. When the replay fetch
  brings in that word unchanged, the corrected word is written into the
  fetch buffer instead, so the replay does not wait for the repair. DMA and
  the scrubber stay off the program TCM from t until the replayed bundle's
  lines are in the fetch buffer.
* Cycle t + 8: the replayed bundle reaches C. Absent new upsets it commits,
  and the hold ends. If a repair found the word uncorrectable (a second
  upset), the replayed read is uncorrectable too, the bundle traps, and the
  hold ends as well.

C counts replays of the bundle at its head. A bundle that finds a correctable
error a third time before it commits or traps takes a precise ECC trap
instead, so a bundle makes progress even when a repair cannot clear its
error. The count clears when a bundle commits or traps.

The sequencer handles one repair at a time. The data TCM has three repair
clients, served in this order: the replay, the rewrite of a correctable word
found by a DMA read, and the scrubber's fix. A repair never carries data from
the original read, so a write that reached the word in between is kept.

Injection uses the same bank paths. A TCM injection is a read-modify-write
that writes the raw word with the masked bits flipped, at the rank below the
repair. Flop arrays take an injection as an XOR on the stored word after any
write of the same cycle.

Scrubber
--------

The scrubber (``ldsp_scrub``) holds SCRUB_CTRL and two copies of one walk
(``ldsp_scrub_walk``), one over the 16,384 data words and one over the 4,096
program words. A walk is a position counter, a pass counter and a counter of
cycles since its last grant that stops at 0xFFFF. The walk requests whenever
it is enabled and that counter has reached INTERVAL, so a new INTERVAL acts
on the word already waited for, and a walk enabled after a long pause
requests at once. The position and the wait restart only on a grant. The
TCM withholds the grant while its scrubber fix slot is full, so a walk never
has more than one correctable word waiting to be rewritten.

Data word w is requested at bank w[3:0] and row w[13:4]. Program word i is
requested by its word index, which the program TCM splits into line bank
i[1], row i[11:2] and word i[0], so the program walk alternates between the
two line banks every two words.

A walk is granted at most once a cycle and its result returns exactly two
cycles after the grant, so two copies of the position, shifted every cycle,
name the word of each result. The finding is registered before it goes to
error control, together with the flags of SCRUB_STAT. It therefore reaches
``scr_ev_*`` three cycles after the grant. A write of SCRUB_CTRL clears the
flags, and a finding in the same cycle sets its flag again. A write of
SCRUB_PASS clears both counts, and a pass that ends in the same cycle counts
as 1.

Error injection
---------------

``ldsp_inject`` holds INJ_ARRAY, INJ_INDEX, the 72 mask bits and ARMED. The
APB slave decodes writes to these registers in the access phase and the
registers take them at the end of it, so an injection armed by that write
can fire in the next cycle. Each cycle the unit checks INJ_INDEX against the
array (an unaligned TCM byte address counts as outside) and fires as the
table below shows. ARMED clears in the cycle after the firing unless INJ_ARM
is written in that cycle, in which case the written value wins.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Target
     - Fires when
     - Output
   * - SRF, VRF, ACC, CTRL, STBUF, FBUF
     - armed
     - one-cycle ``ij_*_fire`` pulse with ``ij_index`` and ``ij_mask``
   * - DTCM, PTCM
     - armed and its request is granted
     - ``ij_dt_req`` or ``ij_pt_req``, driven from the registers until the
       grant
   * - PIPE
     - armed and the stage of INJ_INDEX holds a bundle (``dec_v_r`` or
       ``iss_v_e1`` to ``iss_v_c``)
     - ``ij_par_fire``, only when a mask bit is set
   * - NONE, an unused code, an index outside the array
     - armed
     - ``ij_done`` only

``ij_done`` pulses in the cycle of every firing, and ``ij_array``,
``ij_index`` and ``ij_mask`` show the injection that fires. A write of the
registers or of ARMED changes a TCM request that is still waiting, in the
cycle after the write.

Each pipeline unit compares ``ij_index`` with its own unit and stages and
XORs the match into its parity flop as it is read in that cycle. Where a
stage can hold its bundle (the D to R register and every E1 register), the
flipped value is also written back while the stage holds. The flip therefore
behaves exactly as an upset of the flop at the clock edge that starts the
firing cycle, and it reaches C with the bundle that was in the stage.

Model checking
--------------

Two Murphi models (``model/``, run by ``make model`` with rumur) check the
protocols above at the smallest sizes at which requests collide. Both were
run with two threads and found no error.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Model
     - Checks
     - States
     - Run time
   * - ``ldsp_bankword.m``
     - every read returns the last written value or an error, no write is
       lost, no repair writes stale data, poison is always signalled, wait
       bounds per requester, no unexpected message, no deadlock
     - 876,617
     - 5 s
   * - ``ldsp_pipeline.m``
     - commit in program order, operands and accumulator bases equal the
       committed values, aligner and R agree on every loop-back, fetch
       never goes a different way than the aligner, the replay bound, the
       replay hold, uncommitted stores, a bundle always reaches C again
     - 5,364,084
     - 109 s

The bank word model holds one data TCM word or one program TCM word with
every requester of its arbiter: core load, the check read of a sub-word
store, store drain of a full word and by read-modify-write, DMA read and full
and partial DMA write, scrubber, repair, fetch and replay fetch, with up to
two single-bit upsets at any time. It leaves out more than one store-buffer
entry, and it promotes a drain after 2 cycles instead of 8. With those sizes
the longest waits for the bank are:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Requester
     - Longest wait (cycles)
   * - DMA beat, data TCM
     - 4
   * - DMA beat, program TCM, outside a replay
     - 4
   * - Repair
     - 2
   * - Redirect fetch of a replay
     - 1
   * - Core access in E1
     - 9
   * - Committed store drain
     - 9

The pipeline model runs one loop program through F1 to C cycle by cycle with
the stall, hold and forwarding rules above, the commit check order, replay,
refetch, traps, one interrupt and one halt request, and the fetch, aligner,
R and committed loop counts. Loop counts run from 0 to 2 on the inner level
and 1 to 2 on the outer, and the inner body is either one bundle or ends on
the same bundle as the outer one. To finish in about two minutes the model
leaves out bundles longer than one syllable (a line holds two bundles, so no
bundle crosses a line or straddles a loop end), a fetch buffer deeper than
two lines, values beyond modulo 2, more than one store, counts above 2 and
MTC. It allows per run one E1 hold, one upset of a front-end loop
count and two errors at C, the second only during a replay.

Each model also keeps the earlier rules that the review replaced, behind
constants, and every one of them gives a counterexample:

* Scrubber write without holding the bank: a DMA write between the
  scrubber's read and write is lost.
* Repair from data kept with the bundle: a DMA write between detection and
  repair is lost.
* Read-modify-write without poison: two upsets and a partial DMA write leave
  a clean word holding garbage.
* Repair ranked above the replay fetch: the replay fetch waits two cycles.
* E1 operand without recapture: a consumer held in E1 loses the value of a
  load that commits during the hold.
* E2 accumulator read from the file only: a MAC held one cycle behind another
  MAC starts from a stale accumulator.
* Loop setup without reloading the fetch and aligner counts: the aligner and
  R disagree on the first loop-back.
* Fetch loop-back regardless of where fetch entered the line: a branch from
  the loop-end bundle to the next bundle in its line makes fetch loop back
  while the aligner goes on. Without the restart on a miss, fetch hangs.
* No PC check at C: an upset in the aligner count commits a wrong bundle.
* Replay hold ending only at commit: a replayed bundle that traps keeps the
  hold through the trap handler.

Building the models settled these points:

* Only the repair that belongs to the replay of a fetched word waits for the
  replay's redirect fetch. A repair after a load or a DMA read starts as
  soon as the error is acted on.
* The fetch buffer substitutes the corrected word kept from D only when the
  replay fetch still shows the error. If DMA rewrote the word and a new
  upset hit it before the replay fetch, the replayed bundle executes the word
  as first fetched, which the rule that DMA writes to code need a branch
  already allows.
* The replay cost counts every cycle from detection to the replayed commit
  except E1 holds, and stays within 8.
* Absent upsets, fetch never loses the aligner's line. The restart on a miss
  is only a recovery path, and it reloads the fetch counts from the aligner.

Cycle budgets
-------------

These are estimates from reading the design, not results of simulation or
synthesis.

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Budget
     - Estimate
     - Basis
   * - Taken branch, J, CALL, JR, CALLR, loop setup
     - 2 cycles
     - resolved in R at t, program TCM address in the same cycle, target in
       R at t + 3
   * - Correctable error on any read
     - 8 cycles (specification's limit 12)
     - detected at t, refetch at t + 1, replayed bundle in C at t + 8. A
       read-modify-write already holding a bank can add up to 3
   * - DMA beat waiting for a bank
     - about 4 cycles (specification's limit 16)
     - a beat loses at most once to the core or the drain, then waits only
       for a read-modify-write holding the bank or a repair
   * - MAC-slot use in the 32-tap complex FIR
     - 97 % (specification's target 85 %)
     - 64 output blocks of 64 MAC operations and two read-outs, with loads
       three bundles ahead and hardware loops removing the branches

The R-stage path (register read, forward, compare, next-PC select and program
TCM address setup) is the longest control path and must be confirmed by
synthesis early.
