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
       words, decode, legality, branch and loop-end targets and the
       fall-through PC, parity over the decoded bundle, PC and targets,
       which go to R or to the D to R buffer
   * - R
     - scoreboard, whole-bundle issue, register reads with detection,
       forwarding, branch and loop-setup resolution, redirect, AGU, bank set
       and store-buffer overlap of the load or store, data TCM bank decision
       and E1 hold for the next cycle
   * - E1
     - scalar ALU, vector ALU first stage, MAC operand select and partial
       products, data TCM bank access on registered grants, store data
       encoding
   * - E2
     - MAC products and accumulator read, vector ALU second stage, bank data
       with detection
   * - E3
     - accumulate and read-out, load correction and alignment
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

* D sends its bundle on whenever the D to R buffer is empty. The bundle goes
  to R when R is empty or issues, and into the buffer otherwise.
* R loads from the buffer first when the buffer is full, and D, the aligner
  and fetch stop while it is full.
* A redirect from R empties F1, F2, D and the buffer in the cycle it is
  sent, whether or not its own bundle issues then.
* E1 loads from R when E1 is not held, and gets a bubble when R is empty or
  stalled.
* E2 loads from E1 when E1 is not held, and otherwise gets a bubble.
* E3 and C always load.
* A squash from C (``cm_squash``, one cycle) empties every stage from F1 to
  C and the buffer, discards store-buffer entries not yet committed, clears
  the scoreboard, and restarts fetch at ``cm_restart_pc`` with the committed
  loop state. The squash acts one cycle after C decides it (see Squash).

E1 holds when a memory access in it:

* does not have all its banks granted,
* overlaps an older store-buffer entry that has not drained, or
* is a store that finds no free store-buffer entry.

R does the address work of a load or store on the base and index that it
reads through its own forward network. It forms the address and the
post-modified pointer, the word span, the bank set and rows, the byte lanes
and an overlap vector with one bit per store-buffer entry. The vector covers
every entry that is valid in R, and the entry that the store in E1 takes if
it advances in this cycle, which is compared against that store's registered
address. All of it is registered into E1 when E1 advances. While R stalls or
E1 holds, R recomputes it every cycle from fresh forwards, and a held access
keeps what it registered.

The hold is decided in the cycle before it acts, for the access that will be
in E1 next. That access is the one in E1 when E1 holds and the one in R
otherwise, selected by the load-store unit's own hold copy. For it the unit
forms:

* an overlap block, while (overlap vector AND entries valid next cycle) is
  not zero. The entries valid next cycle leave out the head when it drains in
  this cycle and include the entry that the store in E1 takes, so a load
  right behind a store to the same word holds,
* a full block, when a store will find no free entry next cycle, counting the
  entry that the store in E1 takes,
* a bank request (``ls_core_req_r``, ``ls_core_bank_r``) when the access
  reads banks and is not blocked.

The data TCM arbitrates the request with every other requester for the next
cycle and returns the outcome (``dt_core_win_r``) in the same cycle. The hold
of the next cycle is the block, or a request that lost. It is registered in
one voted triple (``ldsp_tmr_reg``) per consuming unit, so no copy drives the
E1 enables of two units and one upset in one flop of a copy is outvoted.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Wire in ``ldsp_core``
     - Flops
     - Consumer
   * - ``ls_hold_e1_issue``
     - ``u_lsu.u_hold_issue.copy{0,1,2}_q``
     - ``ldsp_issue``
   * - ``ls_hold_e1_scalar``
     - ``u_lsu.u_hold_scalar.copy{0,1,2}_q``
     - ``ldsp_scalar``
   * - ``ls_hold_e1_vmac``
     - ``u_lsu.u_hold_vmac.copy{0,1,2}_q``
     - ``ldsp_vmac``
   * - ``ls_hold_e1_valu``
     - ``u_lsu.u_hold_valu.copy{0,1,2}_q``
     - ``ldsp_valu``
   * - ``ls_hold_e1_errctl``
     - ``u_lsu.u_hold_errctl.copy{0,1,2}_q``
     - ``ldsp_errctl``
   * - ``ls_hold_e1``
     - ``u_lsu.u_hold_lsu.copy{0,1,2}_q``
     - ``ldsp_lsu`` (E1 enables, store-buffer allocation, request select)

Whether the access in R enters E1 depends on the issue decision
(``iss_issue_r``), which is formed late. The bank request therefore does not
wait for it. When E1 does not hold, the R access of a valid load-store slot
asks for its banks whether or not the bundle issues, and a bundle that stays
in R leaves the granted banks idle for a cycle. A squash withdraws the
request, so a halted core (which squashes in every cycle) keeps no banks from
the drains of its last stores. Only the hold takes
``iss_issue_r``, through one gate in front of the hold flops, so a bundle that
does not issue leaves a bubble and no hold.

The address, bank set and overlap formed in R are the one late path into the
data TCM. They end at its grant flops and, one gate behind the core grant, at
the hold copies. In E1 a blocked access never reads, so it never takes the
bank that its own entry needs to drain, and an access leaves E1 only with its
banks granted.

Only the LS unit allocates store-buffer entries, and only from E1, so no
entry can be reused while a held access still points at it.

The registered address fields and the overlap vector are pipeline state like
any other, so R generates two parity bits over them (one over the overlap vector, one over
the rest) and E1 checks them when the access leaves. The post-modify pointer
is left out of the parity, because its adder path is the longest in R. It is
registered a second time as its complement instead, and E1 compares the two
(the complement keeps synthesis from merging the copies). A mismatch in
either check marks the bundle as a parity error, and C flushes and refetches it. An access whose
registered address flipped therefore never commits, and its store-buffer
entry is discarded with the flush.

The slot valid bit of every LS stage is inside that stage's parity, which
also covers the syllable in E1 and the opcode, target, pointer write and
pointer index in E2, E3 and C. These control fields load in every cycle and
reset to zero, so a bubble carries correct parity and so does the state after
reset. A squash that empties a held E1 flips its parity bit with the valid
bit. The checks are not qualified by a valid bit, and a failure found in any
stage travels to C with the stage whether the slot is valid or not, so a
valid bit that flips to 0 still makes the bundle refetch. Only the E1 address
fields, overlap vector and pointer copy are checked while the slot is valid,
because that bit is itself protected.

The wide E1 operand registers of issue load from R whenever E1 is not held,
so their enable is the hold alone and does not wait for the issue decision.
A bundle that does not issue leaves a bubble whose operands nothing uses.

D to R buffer
~~~~~~~~~~~~~

The issue decision settles late in R, so it must not also decide whether D
moves on. Decode therefore keeps a one-bundle buffer beside the D to R
register. The take of D depends only on the buffer's full flag, the redirect
and the squash, and the issue decision ends at the R register, the buffer's
full flag and the E1 registers.

The take itself stays inside decode. Decode sends the front end its full
flag (``dec_full_d``) straight from the flop, and the aligner takes its
bundle whenever it has one and the flag is clear. That take leaves out the
redirect and the squash, because every front-end register that it steps
gives a redirect or squash of the same cycle priority: the aligner PC, the
fetch-buffer head and the aligner loop counts. The kept corrected word is
the one exception, so fetch checks the redirect and the squash itself before
it keeps a word. The front end therefore changes state in every cycle
exactly as it would with decode's take, and the late redirect never crosses
decode. A Yosys equivalence run of the decode and fetch pair against the
revision that sent the take showed every register and output equal. The
run drove both units from one squash and raised the loop setup only with a
redirect, as the core does, and left the take wires and those formed from
them unmatched (``equiv_simple`` and ``equiv_induct``).

This rests on decode and fetch seeing the same squash. Their copies are
separate voted triples, and one upset cannot split them. If a split set
decode's copy alone, D would drop its bundle while the aligner and fetch
moved past it. Fetch misses the restart in that case anyway, so the next
bundle at C fails the PC check and refetches.

The buffer copies D in every cycle in which it is empty, so its wide
registers are enabled by the full flag alone. When R neither issues nor is
empty, the bundle that D sent in that cycle stays in the buffer and the full
flag stops D, the aligner and fetch from the next cycle on. When R issues
with the buffer full, R loads the buffer and D sends its next bundle one
cycle later.

The buffer is empty in steady flow. After a stall every bundle still
reaches R in the cycle it would have reached it with D held instead, so the
taken-transfer cost, zero-overhead loops and the FIR schedule are unchanged.

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Register
     - Bits
     - Contents
   * - ``u_decode.bus_q``
     - 313
     - D to R register, its valid bit (``dec_v_r``) on top
   * - ``u_decode.target_q``
     - 50
     - registered target and fall-through PCs and their even-bank rows
   * - ``u_decode.dec_par_q``
     - 1
     - parity over ``bus_q`` and ``target_q``
   * - ``u_decode.buffer_bus_q``
     - 313
     - buffered bundle in the layout of ``bus_q``
   * - ``u_decode.buffer_target_q``
     - 50
     - buffered targets in the layout of ``target_q``
   * - ``u_decode.buffer_full_q``
     - 1
     - the buffer holds a bundle
   * - ``u_decode.buffer_par_q``
     - 1
     - parity over the three buffer registers above

A redirect or a squash clears the full flag. A buffered bundle that moves to
R in the same cycle has its valid bit cleared there. The loop state needs
nothing more. The aligner steps its count when D sends a loop-end bundle,
whether to R or to the buffer, and the R count steps when the bundle
issues. A redirect reloads the fetch and aligner counts from the R count,
which is right for a buffered loop-end bundle because the redirect discards
it. A squash reloads all of them from the committed counts.

Valid bits and parity
~~~~~~~~~~~~~~~~~~~~~

The valid bits of the D to R register, the buffer and the issue stages E1 to
C are inside the parity of their stage, and the parity check that reaches C
(``iss_par_err_c``) is not qualified by a valid bit. Every register resets to
zero with a zero parity bit, so reset values carry correct parity. The rules
below keep one upset to at most one parity error at C:

* A parity error in the D to R register goes into the E1 parity once, when
  the bundle leaves R by issue or because its valid bit is clear, so a valid
  bit flipped to 0 still reaches C. Behind a held E1 it waits in
  ``u_issue.dec_par_pend_q`` for the next bundle or bubble that enters E1.
* A bundle that moves from the buffer to R takes the buffer's parity less
  the full flag. An empty buffer with bad parity (``buffer_lost``) may have
  lost a bundle through an upset of the full flag, so the error is moved
  into ``dec_par_q`` and the next bundle in R refetches.
* The bubble that enters E2 behind a held E1, and every stage flushed by a
  squash, takes parity computed from its own fields rather than a copy. The
  SB unit's stage registers follow the same rule.

Forwarding by producer identity
-------------------------------

A hold opens bubbles between a producer and its consumer, so the distance
between them in stages says nothing about where the value is. The scoreboard
therefore keeps, for every scalar, vector and accumulator register, the tag
of the youngest in-flight producer. At every consuming point and in every
cycle, forwarding picks the stage register whose tag and write port match
that producer, or the register file when no producer is in flight.

* R consumers (branch operands, JR and CALLR target, LOOP count, load and
  store base and index) see ``iss_sop_r``. Besides the result registers of
  E2, E3 and C, the R network also takes the post-modified pointer from the
  E1 register of the LS unit, so a chain of post-modify accesses on one
  pointer never stalls.
* The R network of the vector operands has only C sources. A producer that
  is in E3 while its consumer is in R is in C during the consumer's first E1
  cycle, where the E1 network reaches it.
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
* The data words of the head entry are decoded on their way to the bank. A
  correctable word is written corrected. An uncorrectable word gets the check
  bits encode(data) XOR P, so a full word is written as poison and the bank's
  merge poisons a partial one. An entry whose address and mask word is
  uncorrectable is dropped without a write, because its target is unknown.
* One event per drained entry reports every error found in it (array STBUF,
  source DRAIN, the entry index), uncorrectable if any of its words is. The
  syndrome is that of the first failing word of the event's class, and the
  address and mask word comes before the data words. Data slots past the entry's
  word count are not checked, because they are never written.
* An injection (``ij_sb_fire``) flips bits of one stored word after any
  allocation of the same cycle. Field 9 is the address and mask word, fields
  0 to 8 the data words.
* The valid and committed flags and the buffer pointers are triplicated and
  voted. The three copies sit in a kept wrapper (``ldsp_tmr_reg``) so that
  synthesis cannot merge them.
* Committed entries drain in order, and each entry drains in one grant of
  all its banks. Full words are written directly. A partial word is read,
  corrected, merged with the new bytes, re-encoded and written while the bank
  is held. An uncorrectable read there writes poison.

The drain works from two head registers, so its request to the data TCM
leaves flops. Slot 0 holds the corrected fields of the head entry and slot 1
those of the entry behind it:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Field
     - Bits
     - Contents
   * - bank set, partial set
     - 16, 16
     - banks of the entry, and those of its partial words
   * - first bank, row, next row
     - 4, 10, 10
     - banks below the first bank take the next row
   * - count, first mask, last mask
     - 4, 4, 4
     - word count and byte masks of the first and last words
   * - syndrome, CE, UE
     - 7, 1, 1
     - result of decoding the entry's address and mask word
   * - check bits
     - 8
     - SECDED over the 77 bits above

Both slots are reloaded every cycle from the entry words as they will be
stored in the next cycle, so an allocation or an injection reaches them at
once. The drain request for the next cycle (``ls_drn_next_req``,
``ls_drn_next_bank``, ``ls_drn_next_part``) comes from slot 0, or from slot 1
when the head leaves in this cycle, which keeps whole-word entries draining
one per cycle. The head drains only with the bank set it requested in the
cycle before, and its rows, masks and event come from slot 0. The data words
are still read from the entry and corrected on their way to the bank.

A slot whose check bits do not match requests nothing and cannot drain or
drop its entry. The next reload rewrites it from the entry, so an upset in a
slot costs the drain a cycle, is corrected without a log entry, and never
writes a wrong bank or row.

A load's bank words are checked in E2, and their raw code words and
syndromes are registered into E3. E3 rotates the code words so that the word
at the access address comes first, then runs a full decoder on each of the
nine words that a vector access can span. A flip in the E3 register of a used
word is therefore corrected as well, while the log and the replay take the
registered E2 results.

There is no store-to-load forwarding. A load or sub-word store that overlaps
an older entry holds in E1 until that entry has drained. A sub-word store also
reads its partial words in E1 exactly as a load does, so an uncorrectable
target word traps the store precisely.

Bank and port arbitration
-------------------------

The data TCM decides every grant in the cycle before the access and
registers it. In each cycle it arbitrates the requests that will stand in the
next one:

* the access that will be in E1 (``ls_core_req_r``, ``ls_core_bank_r``),
* the drain of the entry that will be the head, from the head registers,
* the DMA beat, repair and injection requests on their ports, unless granted
  in this cycle,
* the rewrite and fix slots not granted in this cycle,
* the banks that a read-modify-write holds in the next cycle, known from the
  operations issued in this cycle.

The decision is registered as the granted bank set of each requester, and
in the access cycle a few gates turn it into bank operations:

* The E1 access reads its banks when its hold copy is low, so the core grant
  needs no flop of its own. A load-store slot that did not issue leaves its
  granted banks idle.
* A DMA beat and the scrubber take any bank that the registered grants and
  holds leave idle, and the scrubber also stays off the banks of a presented
  beat. This covers a beat that won the decision and a beat that appeared
  behind a granted one, out of sight of the decision. No request seen by the
  decision loses to such a late grant, so the order above holds, and a DMA
  channel and the scrubber walk keep one access per cycle. A partial DMA
  write takes no bank of a core access that lost the decision.
* The drain goes ahead when its head registers still show the bank set that
  was granted.
* A repair, rewrite, fix, injection or drain stands back from a bank that the
  E1 read or a held write uses, and the drain also from those side grants.
  This never happens without an upset, so an upset in one grant flop can
  delay a requester but never puts two on one bank.

A requester granted in one cycle shows its next request only in the next, so
repairs and injections are granted at most every other cycle, and a repair
starts a cycle after its request. The data TCM ports towards the load-store
unit are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Width
     - Meaning
   * - ``ls_core_req_r``, ``ls_core_bank_r``
     - 1, 16
     - banks read by the access in E1 next cycle, formed late in R
   * - ``dt_core_win_r``
     - 1
     - that access is granted, combinational, ends at the hold copies
   * - ``ls_core_req_e1``, ``ls_core_bank_e1``, ``ls_core_row_e1``
     - 1, 16, 160
     - the access in E1 reads and is not held, from its registers
   * - ``dt_core_gnt_e1``
     - 1
     - the access in E1 reads its banks in this cycle (``ls_core_req_e1``,
       which already excludes a held access)
   * - ``ls_drn_next_req``, ``ls_drn_next_bank``, ``ls_drn_next_part``
     - 1, 16, 16
     - drain of the next cycle's head entry, its banks and partial words
   * - ``ls_drn_req``, ``ls_drn_bank``, ``ls_drn_part``, ``ls_drn_row``,
       ``ls_drn_bmask``, ``ls_drn_code``
     - 1, 16, 16, 160, 64, 624
     - the head entry in this cycle, ready and matching its request
   * - ``dt_drn_gnt``
     - 1
     - the head drains in this cycle
   * - ``ls_drn_urgent``
     - 1
     - the buffer is full or its head has waited eight cycles

Each data TCM bank grants one requester per cycle:

#. a read-modify-write already holding the bank,
#. a repair from the repair sequencer,
#. a DMA beat that has waited eight cycles,
#. a repair for the rewrite of a word that a DMA read found correctable, then
   the scrubber's fix,
#. an injection,
#. a DMA beat that has lost the bank to the core access or a drain,
#. the store drain when the buffer is full or its oldest committed entry has
   waited eight cycles,
#. the core access in E1,
#. a DMA beat,
#. the store drain,
#. the scrubber.

The core access and the drain are granted whole or not at all. A DMA beat
therefore loses a bank at most once to the core or the drain. A beat that
waits only for a held bank is not promoted, and while the core access waits,
no requester below it starts a read-modify-write on its banks. A stream of
partial DMA writes therefore delays a load by at most the hold in progress.
A promoted or aged beat keeps its banks reserved while it waits. Repairs,
injections and scrubber reads use one bank each, so several of them can be
granted in one cycle on different banks.

After a replay the arbiter keeps the banks of the replayed access for it. C
registers the bank set with the replay decision (``cm_rep_bank``): the banks
that the bundle's access read in E1 (``ls_read_c``), or all 16 when the
first-ranked error is in a fetched word or a scalar register. Decode passes
a bundle with a fetch error on with its slots empty, and a scalar register
can be the base or index of the access. The other read errors do not touch
the address, so the replayed access reads exactly the banks registered.

With t the replay decision, the replayed bundle is in R at t + 5, or t + 6
when its fetch waits. In the decisions of t + 5 to t + 8 a core request
whose banks all lie in the kept set ranks just below the sequencer's repair.
Every requester between them (an aged or promoted DMA beat, a rewrite, a
scrubber fix, an injection, an urgent drain) gives way on a kept bank that
such a request asks for, and so does every requester below the core. A
requester that gives way keeps its other banks and is decided again in the
next cycle. Nothing gives way to a request that also asks for other banks,
or while the core does not ask. In the decisions of t + 4 and t + 5 no
rewrite, fix, injection, partial DMA write or partial drain starts on a kept
bank, so no write granted before the first request holds a kept bank past
t + 6. The decision that grants the access ends the reservation early.

A replayed access whose first pass read no banks (after a fetch error) can
hold in E1 for an older store, and then does not ask. While it holds
(``ls_sb_wait_e1``, a flop of the load-store unit) the count stays at its
first step, writes may start on the kept banks, so the stores it waits for
can drain, and the access has the whole reservation after it asks.

The repair, whose first decision is t + 2 at the second rank, waits only
for a write granted in t + 1 or t + 2, so it writes by t + 7. From its first
request an access therefore loses at most two decisions, to the repair or to
a write granted before it asked, and a replayed access reads by t + 8 in R at
t + 5 or t + 6. After a wait for older stores it reads at most three cycles
after its first request.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register in ``ldsp_dtcm``
     - Content
   * - ``replay_step_q``
     - cycles since ``cm_replay``, 1 in t + 2 up to 7 in t + 8, then 0,
       held at 4 while the access in E1 waits for older stores
   * - ``replay_bank_q``
     - ``cm_rep_bank`` taken in the ``cm_replay`` cycle
   * - ``replay_keep_q``
     - the kept banks, loaded in t + 4, cleared by a core grant or after
       t + 8
   * - ``replay_first_q``
     - the kept banks in t + 5 and t + 6, which keep a late partial DMA
       write off them

A repair or an injection reads the word in the cycle of its grant, holds the
bank for the next two cycles and writes in the second of them. A repair
writes ``{check, data}`` as corrected by the decoder, and only when that read
was correctable. An injection writes the raw word XOR its mask. A scrubber
read, like a DMA read, returns its result two cycles after the grant.

The two internal repair clients keep one slot per bank, each holding a row.
A DMA read that finds a correctable word fills the slot of that word's bank,
and a scrubber read that finds one fills the scrubber's slot. A slot requests
its bank at the repair rank from the next cycle and is freed by its grant. To
avoid losing a finding, a requester is held off when a slot it may fill is
busy:

* A DMA read is not granted while one of its two banks has a rewrite pending
  for another row, or while a DMA read of the same bank pair and another row
  is still in flight. A finding on the row that a slot already holds needs no
  second repair.
* A scrubber read is not granted while its bank's fix is pending or while a
  scrubber read of the same bank is in flight.

Every correctable word found by a DMA read or the scrubber is therefore
rewritten, and no slot ever holds two words. A DMA read held off this way
does not reserve its banks, even when aged, so the slot's repair can take
them first. After nine refusals a beat ranks below only a hold in progress
(two cycles), the sequencer's repair (three cycles) and the decisions in
which a replayed access asks for its kept banks or starts its reservation
(at most three). The longest wait is therefore 16 refusals, for a partial
write on the repair's bank that ages in t behind a write granted in t: the
repair is granted in t + 3, a write granted in t + 4 on another kept bank
makes the replayed access lose in t + 5, and the beat is granted in t + 8.
A rewrite or a fix gives way for the same three decisions at most.

Every read-modify-write that merges new bytes reports each word it finds
correctable or poisons, in four event slots per cycle (``dt_rmw_ev[3:0]``).
Slots 0 and 1 take the lowest and the highest bank of the drain, and a drain
has at most two partial words. Slots 2 and 3 take the two words of the
partial DMA write that completes in the same cycle. The AXI port logs the
first poisoned word of a DMA write beat with its response, so that word is
left out of slots 2 and 3, and a write beat shows the AXI port the syndromes
of its poisoned words only. No event of a merge is therefore dropped. A word
that the store buffer has already poisoned (syndrome exactly P) raises no
second poison event here, but a correctable old word under it is still
reported as correctable.

The ports of the data TCM for these requesters are listed below. Each
request is held until its grant.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Width
     - Meaning
   * - ``rp_dt_req``, ``rp_dt_bank``, ``rp_dt_row``
     - 1, 4, 10
     - repair request from the repair sequencer
   * - ``dt_rp_gnt``
     - 1
     - repair granted, the word is written two cycles later if correctable
   * - ``cm_replay``, ``cm_rep_bank``
     - 1, 16
     - replay request from commit's voted flop, and the banks to keep for the
       replayed access, registered with the replay decision
   * - ``ls_read_c``
     - 16
     - banks read in E1 by the access now in C, to commit
   * - ``ls_sb_wait_e1``
     - 1
     - the access in E1 reads banks and holds for an older store or a full
       buffer, registered
   * - ``ij_dt_req``, ``ij_dt_bank``, ``ij_dt_row``, ``ij_dt_mask``
     - 1, 4, 10, 39
     - injection request, mask bits 38:32 flip the check bits
   * - ``dt_ij_gnt``
     - 1
     - injection granted, the flipped word is written two cycles later
   * - ``scr_dt_req``, ``scr_dt_bank``, ``scr_dt_row``
     - 1, 4, 10
     - scrubber read request
   * - ``dt_scr_gnt``
     - 1
     - scrubber read granted
   * - ``dt_scr_rsp``, ``dt_scr_ce``, ``dt_scr_ue``, ``dt_scr_syn``
     - 1, 1, 1, 7
     - scrubber read result, two cycles after the grant
   * - ``dt_rmw_ev``, ``dt_rmw_ue``, ``dt_rmw_addr``, ``dt_rmw_syn``
     - 4, 4, 64, 28
     - read-modify-write events, slots 0 and 1 drain, 2 and 3 DMA, slot k in
       bits [16k+:16] and [7k+:7]
   * - ``ij_sb_fire``, ``ij_index``, ``ij_mask``
     - 1, 16, 39
     - store-buffer injection at the load-store unit, index entry * 16 + field

Each program TCM bank (even and odd lines) grants:

#. a read-modify-write already holding the bank,
#. the redirect fetch of a replay,
#. a repair from the repair sequencer, which starts only after the replay's
   redirect fetch has been granted,
#. a DMA beat that has waited eight cycles (an overdue beat),
#. a repair for the rewrite of a word that a DMA read found correctable, then
   the scrubber's fix,
#. an injection,
#. a redirect fetch that has been refused three times,
#. a DMA beat that lost twice,
#. a scrubber read that has waited 63 cycles (a late walk), except against
   the two one-line reads that follow a two-line read,
#. a redirect fetch, or the two-line read of fetch while the bundle in R
   holds a transfer,
#. a DMA beat that lost once,
#. a sequential fetch,
#. a scrubber read that has waited 15 cycles, on a bank that fetch leaves
   idle,
#. a DMA beat,
#. the scrubber, on a bank that fetch and DMA leave idle.

The replay's fetch ranks above the repair because a repair first would push a
replay past its cycle budget. DMA, the scrubber, repairs and injections stay
off the program TCM from the start of a replay (``cm_replay``) until the
replay's two-line read is granted, so that read waits at most for a
read-modify-write granted in the cycle before. A two-line read needs both
banks, and while it waits it keeps DMA beats ranked below it off both.

Every rank is decided from registers. Fetch forms its own request from its own
flops, and while the bundle in R holds a branch, jump or loop setup (a
transfer, seen in decode's R registers) it also asks for a two-line read,
whether or not the transfer will be taken. The arbiter therefore grants a
redirect from R before the branch resolves. The late redirect only selects the
target line and row against fetch's own line at the banks, and without a
redirect the read is fetch's own line and the one after it. A redirect whose
two-line read was refused (a held write, a repair, an injection or a DMA beat
that lost twice) becomes a two-line restart read in the next cycle. A transfer
whose redirect has already left keeps asking until its bundle leaves R. The
signals between fetch and the program TCM are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Signal
     - Width
     - Meaning
   * - ``fe_req_f1``, ``fe_redirect_f1``
     - 1, 1
     - fetch reads one line or two, from fetch's flops and decode's R
       registers
   * - ``fe_replay_f1``
     - 1
     - the two-line read restarts a replay
   * - ``fe_seq_odd_f1``
     - 1
     - line parity of a one-line read, which picks its bank
   * - ``fe_line_f1``, ``fe_row_f1``
     - 11, 10
     - line and even-bank row, the target of a redirect from R (late)
   * - ``pt_gnt_f1``
     - 1
     - the read is granted, decided from the signals above except the line
       and row

A read-modify-write (a partial DMA write, a repair or an injection) reads its
bank, leaves it idle for a cycle and writes it two cycles after the grant.
Fetch may read the bank in the idle cycle, because a read cannot land between
the read and the write. Every other requester waits for the write. While a
redirect waits, a DMA beat is granted only when it has lost twice or is
overdue, and the port presents one beat at a time. A stream of partial DMA
writes therefore refuses a redirect for at most three cycles: the writes of
the two beats granted just before it, then the grant of the next beat. A
redirect that has been refused three times ranks above every DMA beat that is
not overdue, so from then on it waits only for held writes, repairs,
injections and an overdue beat.

All requesters other than fetch share one response pipe, so only one of them
is granted per cycle. The pipe returns DMA and scrub read data two cycles
after the grant, and it writes a read-modify-write from its second stage. The
repair has three clients, served in this order: the ``rp_pt`` port of the
repair sequencer, the rewrite of a correctable word found by a DMA read, and
the scrubber's fix. The last two queue word addresses in three-entry FIFOs.
A DMA read is granted only while the rewrite FIFO has room for a finding of
its own and of every DMA read still in the pipe. A scrub read is not granted
while the fix FIFO holds an entry. Neither FIFO ever drops a finding.

The merge of a partial DMA write reports its read from the second stage,
as ``pt_fix_ev`` when the word was correctable and written corrected, or as
``pt_poison_ev`` when it was uncorrectable and written as poison. Both share
``pt_poison_addr`` (byte address) and ``pt_poison_syn``. Error control logs
either one in a single slot with array PTCM and source DMA, and raises the
error interrupt for the poisoned word only. Only one merge is in the pipe's
second stage per cycle, so the two events never meet and none is dropped.
The AXI port logs no write event for the program TCM, and each merge finding
is therefore logged once.

A one-bundle loop reads its line in every cycle, or both lines when the
body crosses a line, and a branch in every bundle keeps a two-line read
asked for in every cycle, so the walk would never find a bank that fetch
leaves idle. A counter in the program TCM (``scr_age_q``) therefore counts
the cycles that the walk request has waited and stops at 63. From 15 it
takes an idle bank from a beat that has not lost, and at 63 it takes its
bank from any fetch read other than the replay's, a redirect refused three
times and the one-line reads of the two cycles after a two-line read
(``pair_after_q``). Those two reads bring in the target's next line after
a taken transfer, so a late walk costs a taken transfer a cycle only when
it takes the transfer's own two-line read. The arbiter cannot tell a taken
transfer from one that falls through, because it decides before R resolves,
so a branch in every bundle must not hold the walk off. The grant restarts
the count, so fetch loses at most one read in 64 cycles and DMA at most one
slot in 16. The walk never outranks a beat that has lost twice, so a beat
loses to it at most once and only before its eighth cycle, and the DMA bound
below is unchanged. The replay window keeps the walk off both banks as
before, so the replay bound does not change either.

A DMA beat that has waited eight cycles is overdue. It keeps both banks free
of new injections and rewrite or fix repairs while it waits, because one on
the other bank would still delay the replay fetch that ranks above the beat.
Its own read-modify-write, when it is a partial write, starts at its grant as
usual. An overdue read that waits for room in the rewrite FIFO reserves
nothing, so the rewrites it needs go first. From the eighth cycle the beat
waits at most for the write of a read-modify-write granted before it was
overdue (two cycles), one replay (its ``cm_replay`` cycle and a replay fetch
behind a held write, two cycles) and one sequencer repair on its bank (three
cycles). This counts one replay, one sequencer repair and one injection in
any eight cycles, which is what the arbiter proof with upsets assumes, and
gives a wait of at most 15 cycles. The proof (``make formal``) checks that no
beat is refused 16 times, and the README gives the longest wait seen at the
port in the top-level tests.

The AXI slave keeps up to two beats per channel in a queue and presents the
oldest to its TCM port. A refused beat stays on the port unchanged until its
grant, and while one channel's beat waits the other channel does not take the
port. The grant reaches the slave only through a flop, and the beat behind
the granted one is presented in the cycle after the grant, so no path runs
from either TCM arbiter into the burst counters and a channel still moves one
beat per cycle.

Fetch and loop counts
---------------------

A sequential fetch reads one 128-bit line. A redirect reads the target line
and the next one in the same cycle from the even and odd banks, so a bundle
that crosses a line costs nothing extra. The fetch buffer holds four lines
with their check bits, and the aligner extracts the bundle at its PC across
a line boundary. It waits for the next line only when the bundle starts past
offset 0 and the rest of its line holds no stop bit. A bundle at offset 0
ends in its own line even without a stop bit, because it is cut at four
syllables. If the head entry holds another line than the aligner's PC, or
the bundle needs the next line and the next entry holds another one, fetch
restarts with a two-line read at the aligner's PC. It then predicts
loop-backs from the end of that bundle, so the restart brings the lines that
the bundle needs. A fetch-buffer injection (``ij_fbuf_fire``, ``ij_index`` = entry * 2 + word) flips the
stored code word after any capture of the same cycle, so the bundle that
reads it finds the error in D.

Fetch requests a line from its own registers. It reads ahead as if the
aligner frees two entries in the request cycle, because the entries that the
bundle in D frees are known only after its stop bits are decoded. A line that
arrives at a buffer that is still full is dropped and read again in the same
cycle. A second drop in a row means decode is stalled, and fetch then waits
for real room until a line is captured, which leaves the banks to DMA.

Redirect from R
~~~~~~~~~~~~~~~

A taken transfer (branch, J, CALL, JR, CALLR, LOOP or LOOPI setup) sends
its redirect in the first cycle in which its bundle is in R with the
operands of its own slot ready (``iss_sb_ready_r``: compare operands, JR or
CALLR register, LOOP count). It does not wait for issue, so an E1 hold
(``ls_hold_e1``) or a stall on an operand of another slot delays the bundle
but not the redirect. The redirect empties F1, F2, D and the D to R buffer
and sends the target line and the next one to the program TCM in the same
cycle. The target bundle then waits in the buffer until the transfer
issues. A redirect that loses the program TCM arbitration is kept by fetch
as a two-line restart read of the same lines until it is granted, because
R does not send it again.

D adds the branch offset to the bundle PC and the loop body length to the
fall-through PC, and registers the target, the loop end and the fall-through
PC with the bundle under the parity bit of the D to R register. In R the
compare only selects between these registered PCs. JR and CALLR take their
target from the forwarded register. A two-line read from an odd line takes
the even bank one row on, so D also registers the even-bank row of the
target and of the fall-through PC, and R selects the row together with the
PC. For JR and CALLR both candidate rows are formed from the forwarded
register and its line parity picks one. Fetch passes the row with the line,
so the program TCM address is a select between rows and no increment
follows the compare.

The program TCM grants the read before the redirect is known, because fetch
asks for a two-line read whenever the bundle in R holds a transfer (see the
program TCM ranks above). The redirect ends at the registers that it
reloads in decode, fetch and the aligner, and otherwise reaches only the
line and row select in fetch and the row mux at the banks. Together with the
compare in the scalar unit this is the one path that crosses units late in
the cycle.

A flag kept with the R bundle (``sc_sent_q``) marks a bundle whose redirect
has left. It is set only while the same bundle stays in R, and it is clear
whenever R takes a new bundle or a bubble, is squashed or issues, so each
bundle in R sends exactly one redirect. A squash in the same cycle wins.
The squash is kept off the redirect request itself, to keep it off the
program TCM address, and fetch, the aligner, the loop counts and D all give
the squash priority over a redirect of the same cycle. After a squash the
transfer is fetched again and sends a new redirect.

An upset of a registered target or fall-through PC shows as a parity error
of the D to R register, and the bundle refetches at C. An upset of the flag
either drops a redirect, which the PC check at C turns into a refetch, or
repeats it, which restarts fetch at the same target with the same counts.

With the redirect sent at cycle t and the bundle issued at t + h, the
target is in R at t + 3 or t + h + 1, whichever is later. The taken-transfer
cost is therefore 2 cycles when the bundle issues at once and max(0, 2 - h)
cycles when it waits h cycles in R after its redirect.

Loop counts
~~~~~~~~~~~

Four copies of each loop count exist, because fetch runs ahead of the
pipeline:

* Fetch keeps a count. When it fetches the line that holds the loop end with
  more iterations left, it redirects to the loop start next. It does this
  only when its own path entered that line at or before the loop-end bundle.
  The loop-back reads the start line alone when the body lies in one line,
  and the start line and the next one otherwise.
  A branch into the loop-end line past the end bundle must not loop back,
  because the aligner never will.
* The aligner keeps a second count and steps from the end of the loop-end
  bundle to the start bundle. It marks the bundle with ``fe_lpback_d`` and
  ``fe_lpend_d``.
* R keeps a third count, updated when a loop-end bundle issues without a
  taken transfer. A redirect from R reloads the fetch and aligner counts from
  it, because fetch may already have counted several iterations that the
  redirect discards. Reloading from the committed count would be wrong here,
  because an older loop-end bundle may still be in flight. The reload
  happens in the cycle the redirect is sent, which may come before its
  bundle issues. No other bundle issues in between, so fetch and the aligner
  get exactly the counts they would get at the issue. A loop setup writes
  the loop start, end and new count of its level into fetch and the aligner
  with its redirect, and into the R count only when it issues.
* C holds the committed count, updated when the loop-end bundle commits. A
  squash reloads the other three from it.

The fetch, aligner and R copies each keep two flags beside the count, one set
while the count is not zero and one while it is two or more. A loop step
selects the decremented count and the next flags, which were formed from the
registers in parallel, so no decrement or compare of a count lies between the
step and the next PC or the fetch line. A load of a count (squash, loop setup,
redirect) sets the flags from the loaded value. When a copy does not step, its
flags are formed again from its count, so an upset of the count alone reaches
the flags one cycle later and is then caught like any other count upset.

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

The parity of every stage covers its stage and slot valid bits, and C acts on
a parity error whether or not a bundle is in C. A bubble therefore carries
correct parity, and an upset valid bit is refetched instead of splitting a
bundle. Such a refetch shows in the commit trace like any other.

Squash
------

C decides a squash (``squash_next``) for a refetch, an ECC error, an
interrupt, a halt, a serializing commit (MTC, RFT, HALT) and throughout the
halted state. The squash, the restart PC (``cm_restart_pc``) and the replay
request (``cm_replay``) are flops, so they act in the cycle after the
decision. In that cycle the bundle in C belongs to the squashed ones, and
commit's own squash copy masks every outcome of C: commit, replay, repair,
refetch, trap, interrupt and halt entry, log, counters and trace. Commit
writes no control state in that cycle, so fetch takes the committed loop
registers (``cm_ls0`` to ``cm_lc1``) straight from their words.

Each consuming unit has its own squash copy, a voted triple of
``ldsp_tmr_reg``, so no copy drives more than one unit and one upset cannot
split a bundle between units.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Signal in ``ldsp_core``
     - Consumer
     - Triple in ``u_commit``
   * - ``cm_squash_fetch``
     - ``u_fetch``
     - ``u_squash_fetch``
   * - ``cm_squash_decode``
     - ``u_decode``
     - ``u_squash_decode``
   * - ``cm_squash_issue``
     - ``u_issue``
     - ``u_squash_issue``
   * - ``cm_squash_scalar``
     - ``u_scalar``
     - ``u_squash_scalar``
   * - ``cm_squash_vmac``
     - ``u_vmac``
     - ``u_squash_vmac``
   * - ``cm_squash_valu``
     - ``u_valu``
     - ``u_squash_valu``
   * - ``cm_squash_lsu``
     - ``u_lsu``
     - ``u_squash_lsu``
   * - ``cm_squash``
     - commit, bound checkers
     - ``u_squash_commit``
   * - ``cm_replay``
     - fetch, program TCM, data TCM, repair, error control
     - ``u_replay``

Replay and repair
-----------------

A correctable error is handled without software by squashing the bundle,
repairing the word and fetching the bundle again.

* Cycle t: C finds that the first-ranked error of the bundle is correctable
  (``cm_trc_replay``). The event is logged without a trap record, and
  interrupts and halt requests are held from this cycle on.
* Cycle t + 1: the registered squash and replay request (``cm_replay``) act.
  The bundle and all younger ones are squashed, the bundle now in C does
  nothing, fetch restarts at the bundle's PC (the committed PC), REPLAYS
  counts, and C hands the logged word (array and location) to the repair
  sequencer (``ldsp_repair``).
* Cycle t + 2: the replay's redirect fetch reads the bundle's line and the
  next one at the second rank of the program TCM arbiter.
* Register files (t + 2): the pipeline is empty, so the sequencer re-reads
  the word through a read port of the file, and the file writes the
  corrected code word at the end of that cycle if the re-read is still
  correctable. The replayed bundle reads the file in R at t + 5.
* Data TCM (from t + 2): the sequencer requests a repair at the second rank
  of the bank arbiter. The bank reads the word, holds itself, and two cycles
  after the grant writes the corrected word if the read was correctable. A
  load of the replayed bundle reaches E1 at t + 6 and holds while the bank
  is held, so it always reads the repaired word. From t + 5 the banks of the
  replayed access are kept for it (see Bank and port arbitration).
* Program TCM (from t + 2): the repair of a fetched word ranks below the
  replay's redirect fetch and starts once that fetch has been granted. The
  fetch unit decodes the code words of every bundle that D takes and keeps
  the raw and the corrected code word of the first failing word, with its
  address, when that word is correctable and no older bundle in flight owns
  the kept word. A bundle with a correctable fetched word never commits, so
  the owner is the next bundle to replay for a fetched word, whatever
  younger or wrong-path words D has seen. The owner gives the word up at a
  squash, and at a redirect while it still waits in the D to R buffer, which
  fetch follows from ``dec_v_r`` and ``iss_issue_r`` into a register. A
  replay whose logged word (``cm_rep_array`` PTCM, ``cm_rep_addr``) is the
  kept word arms it. From then on, a fetched copy that still equals the kept
  raw word is written into the fetch buffer corrected, so the replay does
  not wait for the repair, and a loop body fetched again before the repair
  lands is corrected in the same way until D keeps another word. The F2 path
  gains only the 72-bit compare with the kept raw word and one mux, in
  parallel with the line swap. DMA and the
  scrubber stay off the program TCM from t + 1 until the replay's lines are
  read.
* Cycle t + 9: the replayed bundle reaches C. Absent new upsets it commits,
  and the hold ends. If a repair found the word uncorrectable (a second
  upset), the replayed read is uncorrectable too, the bundle traps, and the
  hold ends as well.

C counts replays of the bundle at its head in a two-bit count. A bundle that
finds a correctable error a third time before it commits or traps takes a
precise ECC trap instead, logged with UE clear and written to TREC, so a
bundle makes progress even when a repair cannot clear its error. The count
survives a refetch of the replayed bundle and clears when a bundle commits,
traps or the core enters the fatal halt. ``cm_replay_hold`` is the replay
decision or a nonzero count. Halt requests and interrupts are gated by the count
itself, so in the cycle in which the replayed bundle commits they still wait,
and they act before the next bundle. A CTRL.HALT written during a replay
stays pending until then.

The replay changes no architectural state. Its event goes to error control
like a trap's, with ``cm_ev_trap`` low, so it writes ELOG and ERRCNT but not
TREC, and ``cm_replay`` steps REPLAYS. The commit trace marks it with
``cm_trc_replay``, and it shows no commit, trap or refetch.

The sequencer takes the array and location of the logged word with
``cm_replay`` and drives the ports below. Flop-file repairs need no grant and
take exactly cycle t + 2. TCM repairs wait for their bank. The three flop-file
requests and the two queue valid bits are voted triples (``u_flop_req`` and
``u_entry_v`` in ``u_repair``), so an upset cannot start a repair under a
bundle.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Signal
     - Width
     - Timing
   * - ``rp_srf_req``, ``rp_srf_idx``
     - 1, 5
     - high in t + 2 only, register index
   * - ``rp_vrf_req``, ``rp_vrf_idx``
     - 1, 7
     - high in t + 2 only, index * 8 + granule
   * - ``rp_acc_req``, ``rp_acc_idx``
     - 1, 6
     - high in t + 2 only, index * 16 + lane
   * - ``rp_dt_req``, ``rp_dt_bank``, ``rp_dt_row``, ``dt_rp_gnt``
     - 1, 4, 10, 1
     - from t + 2, held with its bank and row until the grant cycle
   * - ``rp_pt_req``, ``rp_pt_addr``, ``pt_rp_gnt``
     - 1, 12, 1
     - from t + 2, 64-bit word index, held until the grant cycle

Every read port of the flop files runs a SECDED decoder, and its syndrome
and CE and UE flags travel with the bundle to C (from R, and from E2 for the
accumulators). The vector file and the accumulators return the raw data bits
of the word, without correction. A bundle that read a correctable word
replays and reads the repaired word on its second pass, so a raw value
reaches only work that the replay squashes. Vector and accumulator values
are datapath operands of fixed latency, so a raw one cannot delay the
flagged bundle on its way to C. A younger bundle that takes a result of it
through a forward is squashed with it.

The scalar file still returns the corrected word, because a raw base or
index can send the first pass of a load or store to another address. There
the access can hold in E1 for an older store or wait for a bank that the
right address would not, and the wait adds to the replay cost that the
specification bounds. C already ignores a bundle's data-read errors under a
correctable operand error, and a correctable scalar register error already
makes the data TCM keep every bank for the replay. Raw scalar reads
therefore also need a flagged access that neither holds nor waits in E1.

A flop file reads the repair word through a port it already has: port 0 of
the scalar and vector files and the single port of the accumulators. R and
E2 are empty in t + 2, so nothing else uses the port then. The address mux
selects on the sequencer's request flop, so the R-stage and E2 read paths
gain one 2:1 mux level and no new decoder. The vector file picks the granule
and the accumulator file the lane among the port's decoders, whose corrected
words feed only this write. The file writes the corrected data and check
bits only when the read was correctable. A commit write to the same word
would win, but C is empty in t + 2, and an injection in the same cycle flips
the word after the repair.

TCM repairs wait in a two-entry queue in replay order, and only the head
requests its bank, so one TCM repair is in flight at a time. A replay of a
word that is already queued adds no entry, because the queued repair re-reads
the word after that replay's read. Replays come at least nine cycles apart,
since a replayed bundle needs nine cycles to reach C again, while the bank
word model bounds the wait of a repair for its bank to two cycles. The head
has therefore been granted before the next replay, and the second entry is
margin. ``dv/bind/ldsp_repair_sva.sv`` asserts that the queue never
overflows. A replay that found it full would lose its repair, and its bundle
would then replay again and trap on the third error.

The data TCM has three repair clients, served in this order: the replay, the
rewrite of a correctable word found by a DMA read, and the scrubber's fix.
The last two keep a slot per bank (see Bank and port arbitration). A repair
never carries data from the original read, so a write that reached the word
in between is kept.

Replay progress is bounded. Without new upsets the replayed bundle commits
at t + 9 + F + H, where F (0 or 1) is the cycle the replay fetch waits for a
program TCM read-modify-write granted in the cycle before the squash, and H
counts the cycles its data TCM access holds in E1. The kept banks give
F + H <= 2, so the bundle commits by t + 11. If the repair cannot clear the
error, the bundle replays once more and traps on the third error, so the
hold ends at most 22 cycles after the first detection. A refetch for a
parity or PC error in between adds nine cycles, and it needs a new upset.

The committed control words report up to two failing words per cycle to error
control, the lowest uncorrectable one first and then the lowest remaining
one, with their syndromes. Any further failing words are only counted
(``cm_rev_more``), because a slot word always ranks above them in ELOG. Every
correctable word is corrected in place in the cycle it is found, so a commit
write in the next cycle cannot hide an upset from ERRCNT.

The count takes the decode of all 19 words and a popcount behind the slot
picks, which is too late for an output to error control. Commit therefore
registers it, with the rules it had before: correctable words always, and
uncorrectable ones only in the cycle that enters the fatal halt. No squash
masks it, because the control words are checked with or without a bundle in
C. Error control adds the registered count one cycle after the slots and
treats it as an event of the cycle before:

- A counter clear in the cycle the count arrives drops it, because the clear
  came after the words. A clear in the cycle of the words is applied before
  them and leaves the late count to be added.
- The count sets ELOG OVERFLOW only if the log was written in the cycle
  before (``logged_q``), and an ELOG clear or a new event in its cycle takes
  precedence. It never sets ERRIRQ, since an uncorrectable word past the
  slots comes with the fatal halt event.
- The count saturates with the other steps of ERRCNT[CTRL], reset clears the
  flop, and a count registered in the cycle of a fatal halt is still added,
  because error control runs on in the halted state.

ERRCNT is not readable by MFC, and an APB read sees the late words one cycle
after the slot words (``doc/interface.rst``).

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
The walk itself has no rank logic. The program TCM ages its request and
lets an aged one move up (see the program TCM ranks).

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
APB slave decodes a write to one of these registers in its setup phase into a
flop, which is the write enable in the access phase, and the register takes
the write at the end of the access phase, so an injection armed by that write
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
run with two threads on a machine shared with other builds and found no
error.

.. list-table::
   :header-rows: 1
   :widths: 24 46 15 15

   * - Model
     - Checks
     - States
     - Run time
   * - ``ldsp_bankword.m``
     - every read returns the last written value or an error, no core read
       overtakes an older store, no write is lost, no repair writes stale
       data, poison is always signalled, wait bounds per requester, no
       unexpected message, no deadlock
     - 7,777,914
     - 116 s
   * - ``ldsp_pipeline.m``
     - commit in program order, operands and accumulator bases equal the
       committed values, aligner and R agree on every loop-back, fetch
       never goes a different way than the aligner, the replay bound, the
       replay hold, uncommitted stores, a bundle always reaches C again
     - 3,540,051
     - 76 s

The bank word model holds one data TCM word or one program TCM word with
every requester of its arbiter. On the data word the arbiter decides the
grant of the next cycle from the requests held at the start of the cycle,
and the bank works from that grant. The core has one access in R and one in
E1, each a load, the check read of a sub-word store or a full-word store,
and R's overlap and free-entry check counts the store in E1 as well as the
buffer entry. The other requesters are the store drain of a full word and by
read-modify-write, DMA read and full and partial DMA write, repair, and on
the program word the scrubber, fetch and replay fetch, with up to two
single-bit upsets at any time. The program word is still arbitrated in the
cycle of its access. To finish within five minutes the model leaves out the
data TCM scrubber, squashes other than the replay or trap of a failed core
read, more than one store-buffer entry, injections, the aged DMA rank and
the banks kept for a replayed access, and it promotes a
drain and makes a program TCM beat overdue after 2 cycles instead of 8. On
the data word a wait counts the decisions a requester loses, and its access
follows a cycle after the decision that grants it. With those sizes the
waits for the bank are bounded by:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Requester
     - Longest wait (cycles)
   * - DMA beat, data TCM
     - 4
   * - DMA beat, program TCM, outside a replay
     - 4
   * - DMA beat, program TCM, replays included
     - 4
   * - Repair
     - 2
   * - Rewrite of a word found by a DMA read, program TCM
     - 3
   * - Redirect fetch of a replay
     - 1
   * - Core access in E1
     - 9
   * - Committed store drain
     - 9

The data TCM beat's 4 is reached (a bound of 3 fails): the beat loses to a
drain's held write, a repair and its held write, and then the core. The core
access and the drain were checked against 9 and not searched for a lower
bound.

The pipeline model runs one loop program through F1 to C cycle by cycle with
the stall, hold and forwarding rules above, the one-bundle buffer between D
and R, the early redirect and its flag, the commit check order, replay,
refetch, traps, one interrupt or one halt request, and the fetch, aligner,
R and committed loop counts. D stops on the buffer's full flag of the
previous cycle, and a redirect or a squash empties the buffer. C's squash and
restart PC leave from flops. In the cycle after the decision every stage
flushes and the bundle that has reached C is dropped with no outcome. The E1
hold is chosen freely in every cycle, so a hold decided a cycle ahead is
covered. In the model program the branch operand is the last operand of its
bundle to become ready, so the model does not tell the branch slot's
readiness from that of the whole bundle. Loop counts run from 0 to 2 on the
inner level and 1 to 2 on the outer, and the inner body is either one bundle
or ends on the same bundle as the outer one. To finish within five minutes
the model leaves out bundles longer than one syllable (a line holds two
bundles, so no bundle crosses a line or straddles a loop end), a fetch
buffer deeper than two lines, values beyond modulo 2, more than one store,
counts above 2 and MTC. It allows per run one E1 hold, one upset of a
front-end loop count and two errors at C, the second only during a replay.
A run has an interrupt or a halt request but not both, which cut the model
from 7,935,866 states to the figure above.

Each model also keeps the earlier rules that the review replaced, behind
constants, and every one of them gives a counterexample:

* Scrubber write without holding the bank: a DMA write between the
  scrubber's read and write is lost.
* Repair from data kept with the bundle: a DMA write between detection and
  repair is lost.
* Read-modify-write without poison: two upsets and a partial DMA write leave
  a clean word holding garbage.
* Repair ranked above the replay fetch: the replay fetch waits two cycles.
* Overlap check in R against the buffer only: a full-word store is in E1 and
  a load of the same word is in R in cycle n. The load gets the bank for
  n + 1 and reads the old word while the store's entry waits in the buffer.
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
* Redirect flag whose set wins over the clear by the issue of the same
  cycle: the flag outlives its bundle, the loop setup right behind a loop
  setup sends no redirect, and fetch runs down the fall-through path.
* C acting in the cycle of the squash flop: bundle 2 replays at cycle t, and
  at t + 1 bundle 3 is in C and is judged there. Its PC differs from the
  committed PC, so C takes a second squash for a bundle that should have
  been dropped.

The model also keeps the redirect at issue, the rule before the early
redirect. It gives no counterexample and reaches 3,423,877 states. The
checks cannot tell the two apart, because the early redirect changes when
the target arrives and not which bundles commit.

The program TCM rule before the overdue DMA rank (every repair above every
DMA beat) is kept behind a constant too, but at the model's size it gives no
longer DMA wait, because the model has no injection and at most two upsets.
The arbiter proof with upsets finds that rule's counterexample, a beat
refused for 16 cycles behind two replays, their repairs and two injections.

Building the models settled these points:

* A data TCM read-modify-write holds its bank for the cycle after its read
  whatever the read shows, so the decision for that cycle never waits for
  read data. A repair that finds the word clean leaves that cycle unused.
* A grant decided for a core access that is squashed before its E1 cycle
  still reads the bank, and the read data is dropped.
* Only the repair that belongs to the replay of a fetched word waits for the
  replay's redirect fetch. A repair after a load or a DMA read starts as
  soon as the error is acted on.
* The fetch buffer substitutes the corrected word kept from D only when the
  replay fetch still shows the error. If DMA rewrote the word and a new
  upset hit it before the replay fetch, the replayed bundle executes the word
  as first fetched, which the rule that DMA writes to code need a branch
  already allows.
* The replay cost counts every cycle from detection to the replayed commit
  except E1 holds. It is 9 cycles (squash at t + 1, replay fetch at t + 2,
  C at t + 9), and a bound of 8 fails.
* The store-buffer entries of a bundle that C squashes stay until the squash
  flop acts, so for that one cycle they outnumber the stores in flight.
* Absent upsets, fetch never loses the aligner's line. The restart on a miss
  is only a recovery path, and it reloads the fetch counts from the aligner.

Reset
-----

The core reset (``core_rst_n``) leaves the second of two flops without reset
in ``ldsp_reset_sync`` that sample ``rst_n``. It asserts and releases just
after a rising edge of ``clk``, so every flop of the core changes only after
an edge, although each is still an asynchronously reset flop. A TCM macro
therefore sees stable inputs at every edge, also at the edge where reset
asserts, and a write that it takes is done whole on its own row. Registering
every macro input instead would cost the two-cycle taken branch, because the
taken decision in R selects the program TCM address in the same cycle.

The ports must close as soon as ``rst_n`` falls, two edges before the core
reset. The port reset (``port_rst_n``) is ``rst_n`` gated with the core reset,
so it asserts at once and releases with the core. It clears:

* the AXI port flop (``live_q``) that gates every AXI ready and valid output
  and, through them, every handshake inside the port
* the APB slave, whose ``pready`` flop and write-enable flops fall at once,
  so a write whose access phase is cut by reset is not taken
* ``halted_o``, ``err_irq_o`` and ``fatal_o``, which it gates directly

No flop cleared by the port reset drives a macro input. ``make elab`` asserts
this on the flattened core. It counts the 38 macros, selects the input cone
of their ``A_MEN``, ``A_WEN``, ``A_REN``, ``A_ADDR``, ``A_DIN`` and ``A_BM``
pins up to the flops, and fails when the cone holds a flop whose
asynchronous reset is reached from ``rst_n`` through logic, or holds
``rst_n`` itself. Before this reset scheme, that cone held 458 flops cleared
directly by ``rst_n``.

Recovery and removal at the core flops are timed from the synchronizer flop.
The assertion must also settle at the macro inputs before the next edge,
which ``make unit-timing`` and the sign-off script report as ``reset-setup``
and ``reset-hold``.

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
     - 2 cycles, less behind an E1 hold or a stall of another slot
     - redirect at t, the first cycle in R with the branch slot's operands
       ready, program TCM address in the same cycle, target in R at t + 3
       or one cycle after the transfer issues, whichever is later
   * - Correctable error on any read
     - 9 cycles, 11 at most (specification's limit 12)
     - detected at t, registered replay request in t + 1, refetch at t + 2,
       replayed bundle in C at t + 9. A read-modify-write granted before the
       detection delays the refetch by a cycle, and a data TCM access can
       wait in E1 for the repair and for a write started before its banks
       were kept, for C at t + 11 at most. The repair and DMA beats held back
       by the replay can then delay the bundles after the replayed one by a
       few cycles
   * - DMA beat waiting for a bank
     - about 4 cycles (specification's limit 16)
     - a beat loses at most once to the core or the drain, then waits only
       for a read-modify-write holding the bank, a repair or an injection,
       and after eight cycles only for a hold or the sequencer's repair
   * - MAC-slot use in the 32-tap complex FIR
     - 97 % (specification's target 85 %)
     - 64 output blocks of 64 MAC operations and two read-outs, with loads
       three bundles ahead and hardware loops removing the branches. The
       FIR steps its pointers by post-modify only, so the base read in R
       adds no stall
   * - Base or index of a load or store
     - 0 cycles after post-modify, 1 after an SB ALU result in the bundle
       before, 3, 2, 1 after a load at d = 1, 2, 3
     - consumed in R, with the post-modified pointer forwarded from the E1
       register

The R-stage paths are the longest control paths and must be timed after
placement. One is register read, forward, compare, the select between
registered target PCs and the program TCM address setup. The other is
register read, forward, AGU, word span, bank set, overlap compare, the data
TCM arbiter and its grant flops, and the E1 hold copies. The E1 hold, the
issue decision and the redirect do not reach the front end through decode.
A Yosys selection of the combinational fan-out of ``ls_hold_e1`` and of
``iss_issue_r`` in the flattened core (after ``proc`` and ``flatten``), made
before the hold was registered, reached the R register and the buffer's full
flag in decode, the scoreboard, the E1 registers of every unit, the stall
counters of error control and the R loop count in fetch, which all end at
registers. It reached neither the take of D nor any signal of the aligner
or any ``fe_`` output of fetch. The same selection from ``sc_redirect_r`` on
this revision, stopped at flops and macro outputs, reaches decode's take and
registers, fetch's kept-word enable (``keep_new``) and, of the ports of
decode and fetch, only ``fe_line_f1`` and ``fe_row_f1``. It reaches neither
the aligner's take, the fetch-buffer advance nor any ``fe_*_d`` output.
