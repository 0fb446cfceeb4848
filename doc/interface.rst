Loughor-DSP core interface
==========================

The core (``ldsp_core``) is seen from outside through five groups of ports:
a 64-bit AXI4 slave that gives DMA access to both tightly coupled memories,
a 32-bit APB slave for control and status, eight interrupt lines, the halt and
run lines, and three status outputs. One clock (``clk``, 64 MHz) runs the
whole block and one active-low reset (``rst_n``) resets all of it. The program that runs on the core is loaded into the program TCM over AXI
while the core is halted.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 62

   * - Port
     - Dir
     - Width
     - Function and timing
   * - ``clk``
     - in
     - 1
     - Clock for the core, AXI and APB
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, release synchronous to ``clk``. The ports see it at
       once and the core at a later edge (see Reset).
   * - ``s_axi_awid``
     - in
     - AXI_ID_W
     - Write ID (parameter AXI_ID_W, default 4), returned on ``s_axi_bid``
   * - ``s_axi_awaddr``
     - in
     - 32
     - Write byte address
   * - ``s_axi_awlen``
     - in
     - 8
     - Beats minus one
   * - ``s_axi_awsize``
     - in
     - 3
     - Bytes per beat, 2^awsize, at most 8
   * - ``s_axi_awburst``
     - in
     - 2
     - FIXED, INCR or WRAP
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - 1, 1
     - Write address handshake
   * - ``s_axi_wdata``
     - in
     - 64
     - Write data
   * - ``s_axi_wstrb``
     - in
     - 8
     - Byte strobes
   * - ``s_axi_wlast``
     - in
     - 1
     - Last beat of the burst
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - 1, 1
     - Write data handshake
   * - ``s_axi_bid``, ``s_axi_bresp``
     - out
     - AXI_ID_W, 2
     - Write response, one per burst
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 1, 1
     - Write response handshake
   * - ``s_axi_arid``, ``s_axi_araddr``, ``s_axi_arlen``, ``s_axi_arsize``,
       ``s_axi_arburst``
     - in
     - AXI_ID_W, 32, 8, 3, 2
     - Read address, as for writes
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 1, 1
     - Read address handshake
   * - ``s_axi_rid``, ``s_axi_rdata``, ``s_axi_rresp``, ``s_axi_rlast``
     - out
     - AXI_ID_W, 64, 2, 1
     - Read data, one response per beat
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - 1, 1
     - Read data handshake
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB control
   * - ``paddr``
     - in
     - 12
     - Register byte offset
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - Write and read data
   * - ``pready``
     - out
     - 1
     - Low from the fall of ``rst_n`` until the third rising edge of ``clk``
       after its release, and 1 otherwise, so a transfer out of reset takes
       two cycles
   * - ``pslverr``
     - out
     - 1
     - Error response, valid with ``pready`` in the access phase
   * - ``irq_i``
     - in
     - 8
     - Level-sensitive interrupt lines, asynchronous
   * - ``halt_i``
     - in
     - 1
     - Halt request while high, asynchronous. It must stay high until
       ``halted_o`` is 1.
   * - ``run_i``
     - in
     - 1
     - A rising edge starts or resumes a halted core, asynchronous. It must
       stay high for at least two cycles and must rise at least three cycles
       after ``halt_i`` falls.
   * - ``err_irq_o``
     - out
     - 1
     - Error interrupt, the sticky STATUS.ERRIRQ bit
   * - ``halted_o``
     - out
     - 1
     - The core is halted (STATUS.HALTED)
   * - ``fatal_o``
     - out
     - 1
     - Fatal halt (STATUS.FATAL)

Inputs are sampled on the rising edge of ``clk``. ``irq_i``, ``halt_i`` and
``run_i`` pass through two-flop synchronizers and may change at any time, so
they act two to three cycles after they change. Every other input must meet
setup and hold to ``clk``. Outputs change only after a rising edge of
``clk``, except when ``rst_n`` falls.

The core is timed (``syn/ldsp_core.sdc``) with 40 % of the period on each
side left to the SoC fabric and with 0.3 ns of clock uncertainty. The delays
count from the rising edge of ``clk`` at the clock port of the core, and
``rst_n`` is timed against them like the other inputs.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Ports
     - Maximum delay
     - Minimum delay
   * - Inputs, ``rst_n`` included
     - 6.25 ns
     - 0.5 ns
   * - Outputs
     - 6.25 ns
     - 0.5 ns
   * - ``irq_i``, ``halt_i``, ``run_i``
     - not timed
     - not timed

Reset
-----

The core is reset from a copy of ``rst_n`` that two flops without reset take
at rising edges of ``clk``. The core state therefore clears at the second
rising edge after ``rst_n`` falls, or at the third when the fall comes inside
the setup window of the first, and the core leaves reset at the second rising
edge after ``rst_n`` is released. ``clk`` must run while ``rst_n`` is low,
``rst_n`` must stay low for at least two rising edges, and its release must
be synchronous with ``clk``.

The ports see reset as soon as ``rst_n`` falls. From then until the core
leaves reset:

* every AXI ready and valid output is low, so no AXI transfer is accepted
* ``pready`` is low, so an APB transfer waits in its access phase and
  changes nothing
* ``halted_o`` is 1 and ``err_irq_o`` and ``fatal_o`` are 0

Until its state clears, the core runs on as before. Bundles can commit, the
store buffer drains, and DMA beats taken before the fall are written.

Reset halts the core, clears the pipeline, the store buffer, all control
registers, the error log, the trap record, the error counters and the
performance counters, and sets BOOT to 0. The scalar registers, vector
registers and accumulators are cleared to zero with valid check bits. The
contents of both TCMs are not changed by reset and are undefined after
power-up, so software writes every word before reading it. A TCM write that a
macro takes at or before the edge at which the core state clears is done
whole, with valid check bits. A later write, the write of a read-modify-write
whose read is done included, is not started, and its word keeps its old
value. The synchronizers clear to 0, so ``run_i`` held high through reset
counts as a rising edge after reset and starts the core.

``rst_n`` is the AXI ARESETn of the port. The AXI master and the path to the
port must be reset with the core, and bursts in progress when reset asserts
are lost without a response. The AXI ready outputs and ``pready`` rise at the
third rising edge of ``clk`` after ``rst_n`` is released. An AXI transfer
presented before then waits and is handled normally. So does an APB transfer
whose access phase falls in reset or before that edge, and it reads the
registers as reset left them.

Run and halt
------------

After reset the core is halted. A run request (a write of 1 to CTRL.RUN, or a
rising edge of ``run_i``) starts it at the address in BOOT. A halt request (a
write of 1 to CTRL.HALT, or ``halt_i`` high) stops it between bundles. The
bundle that would have committed next does not commit, and its PC becomes the
committed PC. The HALT instruction also halts the core, after it has
committed, with the committed PC at its successor. A later run request
resumes at the committed PC. Run requests are ignored while the core is
running, while ``halt_i`` is high and after a fatal halt. A write with both
CTRL bits set halts. The core acts on ``halt_i`` as it stands and keeps no
request of its own, so a pulse that falls in a squash cycle or during a replay
is lost.

While halted, the core fetches nothing and commits nothing, and CYCLES does
not count. AXI and APB work as usual, so programs and data are loaded while
the core is halted. A halt request waits while a replay is in progress until
the replayed bundle commits or traps.

A fatal halt (a trap raised before the first bundle of a trap handler has
committed) sets STATUS.FATAL, ``fatal_o`` and ERRIRQ, and only reset clears
it.

APB registers
-------------

The master must keep to the APB protocol. A setup phase lasts one cycle and
is followed by the access phase, and ``paddr``, ``pwrite`` and ``pwdata`` hold
from the setup phase until the access phase ends, because the slave decodes a
write in its setup phase.

Out of reset every transfer completes in its access phase without wait
states. A register write or clear takes effect at the edge that ends its
access phase, and a read returns the register as it stood in the setup phase,
so a read right after a write returns the written or cleared value. A CTRL
write is a request that the core acts on some cycles later. A read of
an offset not listed below returns PSLVERR with PRDATA 0. A write to such an
offset or to a read-only register returns PSLVERR and has no effect.
Write-only registers read as 0
without error.

.. list-table::
   :header-rows: 1
   :widths: 12 14 12 10 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4C445350
     - Block identifier ("LDSP")
   * - 0x004
     - CTRL
     - WO
     - 0
     - bit 0 RUN (start or resume a halted core), bit 1 HALT (halt between
       bundles). Each bit acts once when written as 1.
   * - 0x008
     - STATUS
     - RO
     - 0x1
     - bit 0 HALTED, bit 1 FATAL, bit 2 ERRIRQ (the level of ``err_irq_o``),
       bit 3 IN_TRAP_ENTRY (a trap has been taken and the handler's first
       bundle has not committed)
   * - 0x00c
     - BOOT
     - RW
     - 0
     - bits 14:2 start PC for the first run after reset, bits 1:0 read 0
   * - 0x010
     - PC
     - RO
     - 0
     - bits 14:0 committed PC
   * - 0x014
     - IRQ
     - RO
     - 0
     - bits 7:0 synchronized ``irq_i``
   * - 0x020
     - ELOG_INFO
     - RO
     - 0
     - bit 0 VALID, bit 1 OVERFLOW, bit 2 UE, bits 7:4 ARRAY, bits 10:8
       SOURCE, bits 13:12 SLOT, bits 23:16 SYNDROME
   * - 0x024
     - ELOG_ADDR
     - RO
     - 0
     - location of the error (see below)
   * - 0x028
     - ELOG_PC
     - RO
     - 0
     - bits 14:0 PC of the bundle, 0 for an event with no bundle
   * - 0x02c
     - ELOG_CLR
     - WO
     - 0
     - bit 0 clears ELOG VALID and OVERFLOW, bit 1 clears the trap record,
       bit 2 clears ERRIRQ
   * - 0x030
     - TREC_INFO
     - RO
     - 0
     - as ELOG_INFO, for the trap record
   * - 0x034
     - TREC_ADDR
     - RO
     - 0
     - as ELOG_ADDR
   * - 0x038
     - TREC_PC
     - RO
     - 0
     - as ELOG_PC
   * - 0x040 + 4a
     - ERRCNT[a]
     - RW
     - 0
     - events logged for array a (0 to 9), saturating at 0xFFFFFFFF. A write
       of any value clears it.
   * - 0x080
     - CYCLES
     - RW
     - 0
     - cycles while not halted. A write clears it.
   * - 0x084
     - BUNDLES
     - RW
     - 0
     - committed bundles. A write clears it.
   * - 0x088
     - MACBUSY
     - RW
     - 0
     - cycles in which a MAC-slot operation leaves E1. An operation counts
       also when its bundle is later discarded by a restart. An illegal
       bundle, or one with a fetch error, has none. A write clears it.
   * - 0x08c
     - STALLS
     - RW
     - 0
     - cycles, while running, in which a bundle waits in R or E1 holds. A
       cycle in which R holds no bundle does not count, and waits of bundles
       that are later discarded do. A write clears it.
   * - 0x090
     - REPLAYS
     - RW
     - 0
     - replays. A write clears it.
   * - 0x0a0
     - SCRUB_CTRL
     - RW
     - 0
     - bit 0 DEN (scrub the data TCM), bit 1 PEN (scrub the program TCM),
       bits 31:16 INTERVAL. A write also clears the SCRUB_STAT flags.
   * - 0x0a4
     - SCRUB_STAT
     - RO
     - 0
     - bits 13:0 DPOS (next data word), bits 25:16 PPOS (next program word,
       bits 11:2 of its word index, see below), bit 28 DFIX and bit 29 PFIX (a
       correctable word was found and rewritten), bit 30 DUE and bit 31 PUE (an
       uncorrectable word was found)
   * - 0x0a8
     - SCRUB_PASS
     - RW
     - 0
     - bits 15:0 completed data TCM passes, bits 31:16 completed program TCM
       passes, each wrapping modulo 2^16. A write clears both.
   * - 0x0c0
     - INJ_ARRAY
     - RW
     - 0
     - bits 3:0 ARRAY (codes of the ARRAY table), bits 15:8 MASK2 (code bits
       71:64, program words only)
   * - 0x0c4
     - INJ_INDEX
     - RW
     - 0
     - bits 15:0 location of the target word, encoded per array (see below)
   * - 0x0c8
     - INJ_MASK0
     - RW
     - 0
     - code bits 31:0 to flip
   * - 0x0cc
     - INJ_MASK1
     - RW
     - 0
     - code bits 63:32 to flip
   * - 0x0d0
     - INJ_ARM
     - RW
     - 0
     - bit 0 ARMED. A write of 1 arms an injection and a write of 0 disarms
       it. It reads 1 until the injection has fired.

CYCLES, BUNDLES, MACBUSY, STALLS and REPLAYS wrap modulo 2^32. MACBUSY over
CYCLES gives the MAC-slot utilisation of a kernel.

Error log and trap record
~~~~~~~~~~~~~~~~~~~~~~~~~

Every detected error is an event with the fields below. Each event writes the
error log (ELOG) and increments ERRCNT of its array. If ELOG VALID was already
set, OVERFLOW is set as well, and the new event overwrites the other fields.
When several events arrive in one cycle, all of them count in ERRCNT,
OVERFLOW is set, and ELOG keeps the highest-ranked one: a precise trap first,
then an uncorrectable event, and among equals the first of commit,
control-register check, AXI, data TCM drain, program TCM write, store buffer,
scrubber and fatal halt. Every failing word of the committed PC and control
registers counts, and every correctable one is corrected in the cycle it is
found. Among them ELOG keeps the lowest uncorrectable word, or else the lowest
correctable one. An uncorrectable control word and the
fatal halt it causes are events of one cycle, so ELOG keeps the CTRL event
and both count.
An event that causes a precise ECC trap also writes the trap record (TREC).
TREC is written only when its VALID bit is clear. A trap while it is set only
sets TREC OVERFLOW, so the first trap's record is kept until software clears
it. ELOG and TREC are also readable by MFC.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - ARRAY
     - Name
     - Array
   * - 0
     - NONE
     - no array (a fatal halt)
   * - 1
     - PTCM
     - program TCM, and program words in the fetch buffer (they carry the
       program TCM's own check bits, so an error found in a fetched word is
       logged as PTCM wherever the flip happened)
   * - 2
     - FBUF
     - fetch buffer, used as an injection target only
   * - 3
     - PIPE
     - parity of the decoded bundle and PC pipeline registers
   * - 4
     - SRF
     - scalar registers
   * - 5
     - VRF
     - vector registers
   * - 6
     - ACC
     - accumulators
   * - 7
     - DTCM
     - data TCM
   * - 8
     - STBUF
     - store buffer
   * - 9
     - CTRL
     - committed PC, loop and control registers

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - SOURCE
     - Name
     - Found by
   * - 0
     - FETCH
     - decode of a fetched word
   * - 1
     - OPERAND
     - a register or accumulator read
   * - 2
     - LOAD
     - a data read of a bundle (load, or the check read of a sub-word store)
   * - 3
     - DRAIN
     - the store drain
   * - 4
     - DMA
     - an AXI access
   * - 5
     - SCRUB
     - the scrubber
   * - 6
     - REPAIR
     - not used. A repair logs nothing, because the read that started it has
       been logged and the replayed read finds whatever the repair left.
   * - 7
     - CHECK
     - the commit checks (parity, PC successor, control register code)

ELOG_ADDR holds the byte address of the failing 32-bit data word or 64-bit
program word (for the program TCM its own address, 0x0000 to 0x7ff8, also
for DMA events), the register index for the scalar file, index*8 + granule for
the vector file, index*16 + lane for the accumulators, and the entry index
for the store buffer. It is 0 for PIPE, CTRL and NONE. SLOT is the slot whose
read or fetch failed (0 SB, 1 LS, 2 VM, 3 VA). When several slots read the
failing register, SLOT names the first of them in the order SB, LS, VA for
scalar reads and VM, VA, LS for vector reads. A fetch error logs the slot of
syllable 0, and an event with no bundle logs 0. A PIPE event logs SLOT of
the unit whose parity failed (SB for the bundle and PC copy) and SYNDROME 0.
The syndrome is the code's own width (7 or 8 bits) in the low bits. A refetch logs the committed PC in
ELOG_PC, because the PC carried with the bundle may be the value that failed.
An error in the committed PC or a control register is logged as CTRL with
source CHECK, and a fatal halt as NONE with source CHECK.

ERRIRQ is set by every event that has no bundle to trap and is uncorrectable:
a drain that finds an uncorrectable word, an uncorrectable DMA read, a DMA
partial write that wrote poison, an uncorrectable store-buffer entry, an
uncorrectable word found by the scrubber, and a fatal halt. It stays set until ELOG_CLR bit 2 is written. Correctable events
and precise traps do not set it.

A DMA event shows in ERRCNT and ERRIRQ at most 4 cycles, and in ELOG at most
8 cycles, after the AXI response that reports it (SLVERR, or OKAY for a
corrected read). Read events go ahead of waiting write events, so a run of
correctable read beats delays the write events further.

When a register update and a clear from APB fall in the same cycle, the clear
is applied first and the event second. An event is therefore never lost: the
log stays VALID and a counter holds 1.

Of the control words that fail in one cycle, the two that ELOG ranks reach
ERRCNT[CTRL] in that cycle. Any further ones reach it one cycle later, and
then also set OVERFLOW if the log was written in the cycle they were found.
A read whose setup phase falls in that later cycle therefore still misses
them. They are ordered against a clear by the cycle in which they were found,
like the first two. A clear of ERRCNT[CTRL] in that cycle or before it leaves
them counted, and a clear in the next cycle removes them. An ELOG clear in
the next cycle leaves OVERFLOW clear in the same way.

AXI port
--------

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Address range
     - Target
     - Word
   * - 0x0000_0000 to 0x0000_FFFF
     - data TCM, 64 KiB
     - two 32-bit code words per beat
   * - 0x0002_0000 to 0x0002_7FFF
     - program TCM, 32 KiB
     - one 64-bit code word per beat
   * - any other address
     - none
     - DECERR

Both address ranges start on a 4 KiB boundary, and an AXI burst never crosses
one, so every burst lies entirely in one target or entirely outside. The port
supports INCR, FIXED and WRAP bursts of up to 256 beats, narrow transfers
(``awsize`` and ``arsize`` of 0 to 3) and unaligned start addresses, with
beat addresses and byte lanes as AXI4 defines them. Data is little-endian, as
in the core. A size above 3 is not allowed on a 64-bit port, and the port
treats it as 3.

Writes follow the strobes. For the data TCM each 32-bit word is handled on its
own: a word with all four strobes set is written directly, a word with some
strobes set is written by read-modify-write, and a word with none is not
touched. For the program TCM the 64-bit word is written directly when all
eight strobes are set and by read-modify-write otherwise, so a beat with no
strobes set still rewrites the program word corrected, or poisons it when it
is uncorrectable. A read-modify-write
corrects the word it reads, merges the new bytes, re-encodes and writes, and
holds the bank from the read to the write so that nothing else can land in
between. A word that it reads correctable is logged (source DMA, UE clear),
and the beat answers OKAY. When both words of a data TCM beat fail, both are
logged and counted, and ELOG ends with the uncorrectable one, or with the
lower word when both are of one kind. Events of later beats may be logged
before them.

Reads always read whole 64-bit words. A correctable error is corrected in the
returned data, logged (source DMA) and the beat answers OKAY, and the stored
word is then rewritten corrected by a repair (see Replay and repair). Each
beat that reads a correctable word before its rewrite logs its own event, so
one word can log more than once in a narrow or FIXED burst. An uncorrectable
word answers SLVERR on that beat, its data is not valid, and the event is
logged and sets ERRIRQ. The write response of a burst is SLVERR if any beat
wrote poison, DECERR if the burst was outside both targets, and OKAY
otherwise. Write data of a DECERR burst is accepted and discarded, and DECERR
read beats return 0.

Each channel handles its bursts in the order their addresses were accepted,
and responses return in that order whatever their IDs. The read and write
channels are independent, and there is no ordering between them.

Every DMA beat must wait for its bank no more than 16 cycles, and the port
must sustain at least a quarter of 512 MB/s (128 MB/s) under continuous
unaligned vector traffic from the core. A beat's wait counts the cycles in
which it is presented to its TCM and refused, from its first presentation to
its grant. Each channel presents one beat at a time, in burst order, and a
refused beat stays presented unchanged. With no competing requester a channel
moves one beat per cycle, and a beat is presented two cycles after its
address handshake (its write data permitting). The exception is a beat that
needs a read-modify-write on a bank that the previous beat's read-modify-write
still holds, which is granted three cycles after that beat. Partial beats of a
FIXED or narrow burst to one data word move at this rate, and so does a
partial beat to the program TCM that follows a partial beat on the same line
bank. Read data reaches the R channel three cycles after the beat's grant.

The poison rule
~~~~~~~~~~~~~~~

One rule covers every read-modify-write that merges new bytes, whether a
store drain of a partial word or a partial DMA write. (A repair, a scrubber fix
and an injection merge nothing. A repair writes only when its read is
correctable, and an injection writes the raw word it read with the masked bits
flipped.) When its read is uncorrectable, the new
bytes are merged into the data as read, and the word is written with check
bits encode(data) XOR P (the poison code, defined with the SECDED code in the
instruction set specification). The event is logged and sets ERRIRQ, and a
DMA write answers SLVERR. A poisoned word then reads as uncorrectable from
every path: a core load traps precisely, a DMA read answers SLVERR, and a
later read-modify-write poisons it again. Only a full-word write (a store or a
DMA write that covers every byte of the code word) replaces it with a clean
code word. The scrubber leaves an uncorrectable word unchanged.

A sub-word store reads the words it partly overwrites while it executes, as a
load does. If that read is uncorrectable the store traps precisely and writes
nothing. The merge at drain time uses a fresh read, so DMA data written to the
other bytes of the word in between is kept. When that fresh read is
correctable, the word is logged (array DTCM, source DRAIN, UE clear) and
written corrected with the new bytes. A drain has at most two partial words,
and when both fail in one drain ELOG ends with the uncorrectable one, or with
the one in the lower bank when both are of one kind.

Requests that meet
------------------

The store buffer, the DMA port, the core, the scrubber and the repair
sequences share the banks of both TCMs. Each data TCM bank grants one
requester per cycle in this order: a read-modify-write already holding the
bank, the repair of a replayed bundle's word, a DMA beat that has waited eight
cycles, the rewrite of a word that a DMA read found correctable, the
scrubber's fix, an injection, a DMA beat that lost the bank to the core access
or a drain, the store drain when the buffer is full or its oldest committed
entry has waited eight cycles (a promoted drain), the core access in E1, a DMA
beat, the store drain, and the scrubber. While the core access waits, no
requester below it starts a read-modify-write on its banks. After a replay,
the banks that the replayed bundle's access reads (every bank when the
replayed error is in a fetched word or a scalar register) are kept for that
access. In the four cycles from six cycles after the detection, or from its
first request when it first waits in E1 for an older store to drain, the
access ranks on them just below the repair of the replay and above every
other requester, and five and six cycles after the detection no partial DMA
write is granted one of them. The arbiter
decides each grant in the cycle before the access, so requests meet in that
cycle, and a DMA beat or scrubber read presented too late for it takes only a
bank left idle. The outcomes seen at the ports follow.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - A core load and a DMA write on one word in one cycle
     - The bank arbiter orders them. The core access in E1 ranks above a
       fresh DMA beat, so the load returns the old value, but a DMA beat that
       already lost to the core or a drain, or has waited eight cycles, ranks
       above the load, which then returns the new value. Software must treat
       the order as free.
   * - A committed store not yet drained and a DMA read of its word
     - DMA does not see the store buffer. The read returns the value before
       the store, which becomes visible to DMA when it drains.
   * - A store drain and a DMA write on one word
     - A promoted drain goes first, otherwise the DMA beat goes first. A
       DMA beat that lost to the core or a drain, or has waited eight cycles,
       goes ahead of either. Bytes written by both
       end with the later writer's value, and bytes written by only one keep
       that one's value.
   * - A core load after an older store to the same bytes
     - The load waits until the store has drained, so it sees the store.
   * - A sub-word store and a DMA write to other bytes of its word
     - Both sets of bytes are kept, because the drain merges into the word as
       read at drain time.
   * - The scrubber, a DMA write and a draining store on one bank word in one
       cycle
     - The DMA write and the drain are ordered as above, and the scrubber goes
       last. When its read is correctable it asks for a repair, which
       re-reads the word while holding the bank and writes only if that read
       is still correctable, so it never undoes either write.
   * - A repair and any other write on one word
     - The repair re-reads, corrects and writes while holding the bank, and
       writes only if its read still shows a correctable error. Data kept
       from the original read is never written.
   * - A DMA read and a DMA write on one word
     - The channels are independent and the order is free. Each 32-bit data
       word and each 64-bit program word is read whole, either old or new.
   * - Two DMA writes on one word
     - Applied in the order their bursts were accepted.
   * - A DMA write to program words that the core is fetching
     - DMA writes are not coherent with the fetch buffer. The core executes
       the new code only when it reaches it through a taken branch, jump,
       RFT, trap entry or run request after the write response. Software
       branches after such a write. A bundle fetched before the write may
       still execute as first fetched, also when it replays.
   * - A DMA beat and a fetch on one program TCM bank
     - A read-modify-write holding the bank goes first, then a replay's
       redirect fetch, the repair of a replayed word, a DMA beat that has
       waited eight cycles, the rewrite of a word that a DMA read found
       correctable, the scrubber's fix, an injection, a redirect fetch that
       has waited three cycles, a DMA beat that lost twice, a scrubber read
       that has waited 63 cycles (except against the two one-line reads
       after a two-line read), a redirect fetch (with fetch's two-line read
       while a branch, jump or loop setup waits to resolve), a DMA beat that
       lost once, a sequential fetch, a scrubber read that has waited 15
       cycles, a fresh DMA beat and the scrubber. Below fetch the scrubber
       takes only a bank that fetch leaves idle. A read-modify-write
       needs the bank only for its read and its write, and fetch may read the
       bank in the cycle between them.
       While a replay refetches, DMA waits for the replayed bundle's lines.
       Without upsets a stream of partial DMA writes delays a redirect fetch
       by at most three cycles (the writes of the two beats granted just
       before it, then the grant of the next beat), because only a beat that
       has lost twice can take a bank from a waiting redirect.
   * - An injection and any other access on its target word
     - The injection reads the stored code word, flips the masked bits and
       writes it back while holding the bank (TCMs), or flips the bits after
       any write of the same cycle (flop arrays). A write that follows
       replaces the flipped word, as it would replace an upset.
   * - A repair and the scrubber on one word
     - Both use the same atomic re-read, correct and write. The second one to
       hold the bank finds the word clean and writes nothing.
   * - A halt request or an interrupt during a replay
     - Both wait until the replayed bundle commits or traps, then act before
       the next bundle.
   * - An APB clear and a logged event in one cycle
     - The clear applies first, then the event (see above).
   * - CTRL.RUN and a halt request together
     - The halt wins.

Replay and repair
-----------------

A correctable error in a read of a bundle (a fetched word, a register or
accumulator operand, a load or the check read of a sub-word store) never
reaches software. In the cycle that the bundle reaches commit, the event is
logged with UE clear (ELOG and ERRCNT only, never TREC). In the next cycle the
bundle and every younger one are squashed, REPLAYS counts, and the bundle is
fetched again from its own PC. The word that the logged event names is
repaired before the replayed bundle reads it again. Other correctable words that the same bundle
read are found by the replayed bundle and replayed in turn.

A repair reads the word again while holding its bank or port, corrects it and
writes it back, and it writes only if that read is still correctable. It
writes nothing, and logs nothing, when the word has been rewritten in the
meantime or has become uncorrectable. In the second case the replayed bundle
reads the uncorrectable word and traps precisely. The same repair rewrites a
correctable word that a DMA read or the scrubber found.

A bundle replays at most twice in a row. A third correctable error on the same
bundle, before it commits or traps, takes a precise trap with cause ECC and
writes TREC with UE clear. The word of that third error is not repaired, and
its next read replays. From the detection of a replay until the replayed
bundle commits or traps, halt requests and interrupts wait. Without new upsets
a replayed bundle reaches commit nine cycles after the detection, or ten when
a read-modify-write granted in the cycle before the detection still holds a
program TCM line bank. A data TCM access of the replayed bundle can read up
to two cycles late, behind the repair of its word or a read-modify-write
granted before it asked for its banks (see Requests that meet), and the
replayed bundle then commits at most 11 cycles after the detection. A single
correctable error adds at most 12 cycles to a run.

Store-buffer entries are not replayed. A correctable error in an entry's
data, address or masks is corrected as the entry drains and logged (array
STBUF, source DRAIN, ELOG_ADDR the entry index). An uncorrectable data word
follows the poison rule. An entry whose address and mask word is
uncorrectable is dropped without a write. Its event names the entry (STBUF,
DRAIN, UE) and sets ERRIRQ.

Scrubber
--------

The scrubber walks both TCMs in the background, one word at a time, in
increasing address order and then round again. The data TCM walk (DEN) and
the program TCM walk (PEN) are separate and run side by side. Each walk
requests its next word INTERVAL cycles after its last read was granted, at the
lowest rank of the bank arbiter. The program walk rises in rank while it waits
(see Requests that meet), so fetch cannot hold it off. A clean word is left
alone. A correctable word
is logged (source SCRUB, UE clear) and rewritten by a repair. An uncorrectable
word is logged (source SCRUB, UE set), sets ERRIRQ and is left as it is, so
poison stays poison. Each finding counts in ERRCNT of its array, with
ELOG_ADDR the byte address of the word and ELOG_PC 0.

Both walks are off after reset and start at word 0. Clearing an enable stops
that walk after the read in flight, and setting it again resumes at the
position held in SCRUB_STAT. A pass ends when the walk wraps from the last word
to word 0. Without competing traffic a pass takes (INTERVAL + 1) cycles per
word: 16,384 cycles for the data TCM and 4,096 for the program TCM at INTERVAL
0. The program walk visits every 64-bit word, and PPOS shows bits 11:2 of the
next word index, that is its row within the two line banks.

While the core runs, the program walk keeps a guaranteed rate whatever fetch
does, in loops of one bundle and in code with a branch in every bundle. At
INTERVAL i it is granted its next word at most i + 66 cycles after the last
one. Each cycle in which one of the following keeps it off adds one cycle to
that bound:

* a replay, from its detection until its two-line read,
* a repair, a scrubber fix or an injection,
* a read-modify-write holding the word's line bank,
* a DMA beat that has lost twice or has waited eight cycles,
* a redirect fetch that has waited three cycles.

At INTERVAL 0 without DMA and upsets the program walk therefore reads at least
one word in every 66 cycles, and a pass takes at most 270,336 cycles (4.2 ms at
64 MHz). Most of the time it is much faster, because it reads any line bank
that fetch leaves idle at once. The walk takes a line bank away from fetch at
most once in 64 cycles, and a slot from DMA at most once in 16. Such a read can cost a one-bundle loop one cycle, and a taken
transfer whose own two-line read it takes costs three cycles instead of two.
With PEN clear the walk never delays fetch or DMA.

A new INTERVAL applies to the word that a walk is waiting for, and a walk
that is enabled after a pause of at least INTERVAL cycles requests at once.
Clearing an enable withdraws a request that has not been granted. A pass
count increments in the cycle after the read of the last word is granted,
when the position shows 0 again. A finding sets its SCRUB_STAT flag three
cycles after its read was granted. A write of SCRUB_CTRL in that cycle clears
the flags first, so the new finding stays flagged, and a write of SCRUB_PASS
in the cycle in which a pass ends leaves that count at 1.

Error injection
---------------

Software flips chosen bits of one stored code word, so that detection,
correction, logging and replay run as for an upset. INJ_ARRAY names the
array, INJ_INDEX the word and INJ_MASK0, INJ_MASK1 and MASK2 the code bits to
flip. One set bit makes a correctable error and two make an uncorrectable
one. A code word is ``{check, data}``, so for a 39-bit word the mask bits 38:32
(INJ_MASK1 bits 6:0) are its check bits.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - ARRAY
     - INJ_INDEX
     - Fires
   * - PTCM
     - byte address of the 64-bit word (0x0000 to 0x7ff8)
     - when its repair-rank read-modify-write is granted
   * - FBUF
     - entry * 2 + word (entries 0 to 3 of the fetch buffer, word 0 or 1)
     - in the next cycle
   * - PIPE
     - unit * 8 + stage, with unit 0 the bundle and PC copy, 1 SB, 2 LS,
       3 VM, 4 VA, and stage 0 R (unit 0 only), 1 E1, 2 E2, 3 E3, 4 C.
       Any set mask bit flips the register's parity bit once.
     - in the next cycle in which that register holds a bundle, for SB and
       LS a bundle with an operation in that slot
   * - SRF
     - register index
     - in the next cycle
   * - VRF
     - index * 8 + granule
     - in the next cycle
   * - ACC
     - index * 16 + lane
     - in the next cycle
   * - DTCM
     - byte address of the 32-bit word
     - when its repair-rank read-modify-write is granted
   * - STBUF
     - entry * 16 + field, with field 0 to 8 the data words of the entry and
       9 its address and mask word
     - in the next cycle
   * - CTRL
     - protected word 0 to 18: control registers 0 to 16, SCRATCH as 17 and
       the committed PC as 18
     - in the next cycle

"The next cycle" is the cycle after the APB access phase that writes INJ_ARM.
A TCM injection reads the stored code word, flips the masked bits without
correcting it, and writes it back while holding the bank, at the rank just
below the repair. A flop array is flipped after any write of the same cycle.
An injection fires once, and INJ_ARM then reads 0. Writes to the other
injection registers while ARMED is set change the injection that will fire.
An ARRAY of NONE or an index outside the array fires in the next cycle and
changes nothing. The injection writes only the raw code word, so no read
bypasses its check.

A TCM byte address that is not aligned to its word is outside the array. A
PIPE injection flips the register as it stands in the cycle in which it fires,
as an upset at the clock edge that starts that cycle would, so the flip
travels with the bundle that the stage holds. The SB and LS registers are
checked only under an operation of their slot, so an injection there waits
past bundles without one, and INJ_ARM reads 1 until it fires. A PIPE injection
with no mask bit set fires and flips nothing. A write to INJ_ARM in the cycle
in which an injection fires does not stop it, and the written value then
decides whether a new injection is armed. A TCM injection that is waiting for
its bank takes a write of the injection registers from the next cycle, and a
write of 0 to INJ_ARM withdraws it.

