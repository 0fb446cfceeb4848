Loughor-DSP instruction set
===========================

Loughor-DSP issues one bundle per cycle. A bundle holds up to four 32-bit
syllables, one for each slot it uses, and executes as a unit: every operand of
every syllable is read from the state before the bundle, and every result is
written after it. A bundle either commits whole or changes nothing.

Architectural state
-------------------

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - State
     - Size
     - Notes
   * - ``r0`` to ``r31``
     - 32 x 32 bits
     - Scalar registers. All are ordinary registers. ``r31`` receives the
       link of CALL and CALLR.
   * - ``v0`` to ``v15``
     - 16 x 256 bits
     - Vector registers of sixteen signed 16-bit lanes. Lane i is bits
       16i+15 to 16i.
   * - ``a0`` to ``a3``
     - 4 x 16 x 40 bits
     - Accumulators of sixteen signed 40-bit lanes.
   * - PC
     - 15 bits
     - Byte address in the 32 KiB program memory, always a multiple of 4.
       PC arithmetic wraps modulo 32 KiB.
   * - Control registers
     - 26 x 32 bits
     - Read with MFC and written with MTC (see `Control registers`_).

Reset clears every scalar register, vector register, accumulator and control
register to zero. Data memory is 64 KiB and little-endian. Program memory
holds one syllable per aligned 32-bit word, and the 64-bit program word w
contains the syllable at byte address 8w in bits 31:0 and the one at 8w+4 in
bits 63:32.

Syllables and bundles
---------------------

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 31
     - stop
     - 1 marks the last syllable of the bundle
   * - 30:29
     - slot
     - 0 SB (scalar and branch), 1 LS (load-store), 2 VM (vector MAC),
       3 VA (vector ALU and permute)
   * - 28:23
     - opcode
     - Operation within the slot
   * - 22:0
     - operands
     - Slot-specific formats below

A bundle starts at its PC and runs up to and including the first syllable with
the stop bit set, so it holds one to four syllables. Its length ``len`` is the
number of syllables, and its end is PC + 4*len. The slots may appear in any
order. The successor of a bundle is the bundle at its end unless a control
transfer or a loop-back says otherwise.

Every slot has a NOP (opcode 0). A bundle that uses fewer slots simply leaves
the others out.

Bundle legality
---------------

Decode checks every bundle. A bundle breaking any rule below raises the
illegal-bundle exception (cause ILLEGAL) at commit and changes no state.

#. The first four syllables at PC contain no stop bit.
#. Two syllables name the same slot.
#. A syllable has a reserved opcode. Opcodes not listed in the slot tables
   below are reserved, and so are LS opcodes with mode 3, LS operation codes
   7, 8, 13, 14 and 15, and the LS opcodes 0x10 and 0x20 (no access in the
   indexed or post-modify mode).
#. A must-be-zero field is not zero. These fields are: bits 7:0 of an SB
   register-register operation, bits 17:16 of MOVHI, bits 7:0 of an LS access
   in indexed mode, bit 6 of every VM syllable, ``va`` and ``conj`` of VRD and
   ACLR, and ``imm[5:4]`` of VSLL, VSRL and VSRA.
#. Two syllables of the bundle write one scalar register. The scalar writes
   are: the SB result (including the ``r31`` link of CALL and CALLR), the LS
   load data, the LS post-modified pointer, and the VA scalar result.
#. The bundle writes more than two vector registers. The vector writes are a
   VLD, a VA vector result and a VRD.
#. Two syllables of the bundle write one vector register.
#. MFC or MTC names a control register index of 26 or above, or MTC names a
   read-only control register.
#. A VRD shift is above 39.
#. A LOOP or LOOPI has a body length of zero.
#. A scalar load in post-modify mode has ``rt`` equal to ``rb``.
#. A VLD or VST has ``rt[4]`` set.

Operand fields that an instruction does not use and that are not listed in
rule 4 are ignored. Assemblers write them as zero.

Scalar and branch slot
----------------------

Formats
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Format
     - Operand bits
   * - RR
     - ``rd[22:18] rs1[17:13] rs2[12:8]``, bits 7:0 zero
   * - RI
     - ``rd[22:18] rs1[17:13] imm13[12:0]``
   * - MI
     - ``rd[22:18] imm18[17:0]`` (MOVHI: ``imm16[15:0]``, bits 17:16 zero)
   * - BR
     - ``rs1[22:18] rs2[17:13] off13[12:0]``
   * - JP
     - ``off23[22:0]``
   * - JR
     - ``rs1[17:13]``
   * - LP
     - ``lvl[22] rs1[17:13] len13[12:0]`` (LOOPI: ``lvl[22] cnt9[21:13]
       len13[12:0]``)
   * - CR
     - MFC ``rd[22:18] creg[12:8]``, MTC ``rs1[17:13] creg[12:8]``
   * - TR
     - TRAP ``imm8[7:0]``

Every immediate and offset is sign-extended, including those of the logical
operations. Shifts use bits 4:0 of ``rs2`` or of the immediate.

Operations
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 10 8 74

   * - Opcode
     - Mnemonic
     - Format
     - Operation
   * - 0x00
     - NOP
     - any
     - None
   * - 0x01
     - ADD
     - RR
     - rd = rs1 + rs2 (modulo 2^32)
   * - 0x02
     - SUB
     - RR
     - rd = rs1 - rs2
   * - 0x03
     - AND
     - RR
     - rd = rs1 & rs2
   * - 0x04
     - OR
     - RR
     - rd = rs1 | rs2
   * - 0x05
     - XOR
     - RR
     - rd = rs1 ^ rs2
   * - 0x06
     - SLL
     - RR
     - rd = rs1 << rs2[4:0]
   * - 0x07
     - SRL
     - RR
     - rd = rs1 >> rs2[4:0], zero fill
   * - 0x08
     - SRA
     - RR
     - rd = rs1 >> rs2[4:0], sign fill
   * - 0x09
     - SLT
     - RR
     - rd = 1 if rs1 < rs2 (signed), else 0
   * - 0x0a
     - SLTU
     - RR
     - rd = 1 if rs1 < rs2 (unsigned), else 0
   * - 0x0b
     - MUL
     - RR
     - rd = low 32 bits of rs1 x rs2 (signed)
   * - 0x0c
     - MIN
     - RR
     - rd = smaller of rs1, rs2 (signed)
   * - 0x0d
     - MAX
     - RR
     - rd = larger of rs1, rs2 (signed)
   * - 0x10
     - ADDI
     - RI
     - rd = rs1 + imm
   * - 0x11
     - ANDI
     - RI
     - rd = rs1 & imm
   * - 0x12
     - ORI
     - RI
     - rd = rs1 | imm
   * - 0x13
     - XORI
     - RI
     - rd = rs1 ^ imm
   * - 0x14
     - SLLI
     - RI
     - rd = rs1 << imm[4:0]
   * - 0x15
     - SRLI
     - RI
     - rd = rs1 >> imm[4:0], zero fill
   * - 0x16
     - SRAI
     - RI
     - rd = rs1 >> imm[4:0], sign fill
   * - 0x17
     - SLTI
     - RI
     - rd = 1 if rs1 < imm (signed), else 0
   * - 0x18
     - SLTIU
     - RI
     - rd = 1 if rs1 < imm (both unsigned after sign extension), else 0
   * - 0x19
     - MOVI
     - MI
     - rd = imm18 sign-extended
   * - 0x1a
     - MOVHI
     - MI
     - rd = {imm16, rd[15:0]} (reads rd)
   * - 0x20
     - BEQ
     - BR
     - if rs1 == rs2, PC = PC + 4*off13
   * - 0x21
     - BNE
     - BR
     - if rs1 != rs2, PC = PC + 4*off13
   * - 0x22
     - BLT
     - BR
     - if rs1 < rs2 (signed), PC = PC + 4*off13
   * - 0x23
     - BGE
     - BR
     - if rs1 >= rs2 (signed), PC = PC + 4*off13
   * - 0x24
     - BLTU
     - BR
     - if rs1 < rs2 (unsigned), PC = PC + 4*off13
   * - 0x25
     - BGEU
     - BR
     - if rs1 >= rs2 (unsigned), PC = PC + 4*off13
   * - 0x26
     - J
     - JP
     - PC = PC + 4*off23
   * - 0x27
     - CALL
     - JP
     - r31 = PC + 4*len, PC = PC + 4*off23
   * - 0x28
     - JR
     - JR
     - PC = {rs1[14:2], 2'b00}
   * - 0x29
     - CALLR
     - JR
     - r31 = PC + 4*len, PC = {rs1[14:2], 2'b00}
   * - 0x2a
     - LOOP
     - LP
     - set up loop level ``lvl`` with count rs1 (unsigned)
   * - 0x2b
     - LOOPI
     - LP
     - set up loop level ``lvl`` with count cnt9 (unsigned)
   * - 0x30
     - MFC
     - CR
     - rd = control register ``creg``
   * - 0x31
     - MTC
     - CR
     - control register ``creg`` = rs1 (serializing)
   * - 0x38
     - TRAP
     - TR
     - raise cause TRAP
   * - 0x39
     - RFT
     - none
     - PC = EPC, IE = PIE (serializing)
   * - 0x3a
     - HALT
     - none
     - commit, then halt (serializing)

Branch and jump offsets count syllables from the PC of the bundle that holds
the branch, and every target wraps modulo 32 KiB. The link written by CALL and
CALLR is the end of the calling bundle, zero-extended to 32 bits. A
``rs1`` that is also written in the same bundle is read before the write, as
every operand is.

MTC, RFT and HALT are serializing. After such a bundle commits, younger
bundles are discarded and fetch restarts at its successor (for RFT, at EPC).
A value written by MTC takes effect for the next bundle. HALT commits, and the
core then halts with its committed PC at the successor, where a run request
resumes it.

MFC returns the control register as written by every older bundle. LOOP,
LOOPI and loop-end bundles update LS, LE and LC at commit without
serializing, so an MFC of LS0 to LC1 that reaches commit within three cycles
of such an update is refetched, which costs the restart time and is
otherwise invisible. CYCLE, IRQPEND and the error records change
independently of the program.

Hardware loops
--------------

There are two loop levels. Level 0 is the inner one. Each has a start (LS0,
LS1), an exclusive end (LE0, LE1) and a count (LC0, LC1). A level with a count
of zero is inactive.

LOOP and LOOPI in a bundle at PC with length ``len`` set, at commit::

   LSk = PC + 4*len
   LEk = LSk + 4*len13
   LCk = count

where ``len13`` is the body length in syllables and the count is the
unsigned value of ``rs1`` or of ``cnt9``. With a count of zero the body is
skipped, the successor is LEk and LCk stays zero. Otherwise the successor is
LSk. A loop setup costs two cycles once. Iterations cost nothing while no
other requester uses the program TCM. With the program scrubber walk on, one
iteration in 64 cycles can cost one cycle (see the interface specification,
Scrubber).

The loop-end bundle of level k is a bundle whose end equals LEk. When it
commits, the successor is chosen as follows:

#. If the bundle takes a control transfer (a taken branch, J, CALL, JR, CALLR,
   LOOP or LOOPI, RFT), the transfer wins. No loop-back happens and no count
   changes.
#. Otherwise, if its end equals LE0 and LC0 >= 1: when LC0 > 1 the successor
   is LS0 and LC0 decreases by one. When LC0 = 1, LC0 becomes 0 and level 1 is
   checked in the same way at the same end.
#. Level 1 is checked only when level 0 did not loop back: if its end equals
   LE1 and LC1 >= 1, LC1 > 1 gives successor LS1 and LC1 - 1, and LC1 = 1
   gives LC1 = 0 and the sequential successor.

Two loops may end on the same bundle. The inner level then runs out first,
and only its last pass lets the outer level loop back. A bundle that starts
before LEk and ends after it never triggers level k. Fetch has then already
turned back at the loop end and restarts from the end of the bundle, at the
cost given in the event table. The minimum body is one bundle. An MTC bundle
that is also a loop-end bundle takes its successor and count update from the
values before the MTC, and the value written by MTC replaces the count update.
HALT in a loop-end bundle halts at the successor given by these rules.

Load-store slot
---------------

The LS opcode is ``{mode[1:0], op[3:0]}``. ``rt[22:18]`` names the data
register (for VLD and VST, ``v`` register ``rt[21:18]`` with bit 22 zero) and
``rb[17:13]`` the base or pointer.

.. list-table::
   :header-rows: 1
   :widths: 10 12 26 52

   * - mode
     - Name
     - Operand bits 12:0
     - Address and update
   * - 0
     - offset
     - ``imm13[12:0]``
     - addr = rb + imm13
   * - 1
     - indexed
     - ``ri[12:8]``, bits 7:0 zero
     - addr = rb + ri
   * - 2
     - post-modify
     - ``agu[12] inc12[11:0]``
     - addr = rb, then rb = AGU\ :sub:`agu`\ (rb, inc12)
   * - 3
     - reserved
     -
     -

.. list-table::
   :header-rows: 1
   :widths: 8 10 82

   * - op
     - Mnemonic
     - Operation
   * - 0x0
     - NOP
     - None (only with mode 0, so the NOP opcode is 0x00)
   * - 0x1
     - LB
     - rt = byte, sign-extended
   * - 0x2
     - LBU
     - rt = byte, zero-extended
   * - 0x3
     - LH
     - rt = halfword, sign-extended
   * - 0x4
     - LHU
     - rt = halfword, zero-extended
   * - 0x5
     - LW
     - rt = word
   * - 0x6
     - VLD
     - vt = 32 bytes (lane i = halfword at addr + 2i)
   * - 0x9
     - SB
     - byte = rt[7:0]
   * - 0xa
     - SH
     - halfword = rt[15:0]
   * - 0xb
     - SW
     - word = rt
   * - 0xc
     - VST
     - 32 bytes = vt

The address is the 32-bit sum of its parts, with ``imm13`` and ``inc12``
sign-extended. The access raises the address exception when the address has
any of bits 31:16 set, when address + size exceeds 0x10000, or when it is not
naturally aligned (halfword to 2, word to 4). A vector access is 32 bytes at
any even address.

In post-modify mode the pointer is updated by address generator ``agu`` (0
or 1) with its control registers AMk, ABk and ALk. The updated pointer is
written for loads and stores alike. A scalar load in post-modify mode with
``rt`` equal to ``rb`` is illegal. A store in post-modify mode stores ``rt``
as read before the bundle. A bundle that traps writes nothing, the pointer included.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - AMk[1:0]
     - Mode
     - Update of pointer p by signed increment i
   * - 0
     - linear
     - p' = p + i
   * - 1
     - circular
     - q = p + i. If q >= ABk + ALk then q = q - ALk. If q < ABk then
       q = q + ALk. p' = q
   * - 2
     - bit-reversed
     - with n = AMk[7:4], p' = {p[31:n], rev\ :sub:`n`\ (rev\ :sub:`n`\
       (p[n-1:0]) + rev\ :sub:`n`\ (i[n-1:0]))}, the sum taken modulo 2^n
   * - 3
     - linear
     - as mode 0

The circular update uses 32-bit unsigned arithmetic: q = p + i wraps modulo
2^32, and the comparisons are unsigned with ABk + ALk taken to 33 bits.
Software keeps p inside the buffer and \|i\| below ALk. With a negative
increment the buffer must also start at or above \|i\| (ABk >= -i),
because p + i would otherwise wrap to a large value. ``rev_n`` reverses the
order of n bits, and with n = 0 the bit-reversed update leaves p unchanged.

Vector MAC slot
---------------

Operand bits: ``acc[22:21] va[20:17] vb[16:13] bc[12] lane[11:8] conj[7]``,
bit 6 zero, ``shift[5:0]``.

.. list-table::
   :header-rows: 1
   :widths: 8 10 82

   * - Opcode
     - Mnemonic
     - Operation (for every lane i, or complex lane k)
   * - 0x00
     - NOP
     - None
   * - 0x01
     - VMUL
     - acc[i] = va[i] x b[i]
   * - 0x02
     - VMAC
     - acc[i] = sat40(acc[i] + va[i] x b[i])
   * - 0x03
     - VMSU
     - acc[i] = sat40(acc[i] - va[i] x b[i])
   * - 0x04
     - CMULR
     - acc[2k] = Re(a\ :sub:`k` x b\ :sub:`k`)
   * - 0x05
     - CMACR
     - acc[2k] = sat40(acc[2k] + Re(a\ :sub:`k` x b\ :sub:`k`))
   * - 0x06
     - CMSUR
     - acc[2k] = sat40(acc[2k] - Re(a\ :sub:`k` x b\ :sub:`k`))
   * - 0x07
     - CMULI
     - acc[2k+1] = Im(a\ :sub:`k` x b\ :sub:`k`)
   * - 0x08
     - CMACI
     - acc[2k+1] = sat40(acc[2k+1] + Im(a\ :sub:`k` x b\ :sub:`k`))
   * - 0x09
     - CMSUI
     - acc[2k+1] = sat40(acc[2k+1] - Im(a\ :sub:`k` x b\ :sub:`k`))
   * - 0x0a
     - VRD
     - v[vb][i] = sat16(round(acc[i] >> shift))
   * - 0x0b
     - ACLR
     - acc[i] = 0

Lanes are signed 16-bit and accumulator lanes signed 40-bit. Products are
exact (a 16 x 16 product fits in 32 bits). Complex lane k is the pair of lanes
2k (real part) and 2k+1 (imaginary part), for k = 0 to 7::

   Re(a x b) = a[2k] b[2k]   - a[2k+1] b[2k+1]
   Im(a x b) = a[2k] b[2k+1] + a[2k+1] b[2k]

With ``conj`` set the second operand is conjugated, which negates every
product that contains b[2k+1]. The negation is applied to the exact product,
so b = -32768 needs no special case. ``conj`` has no effect on real
operations. The real operations write all sixteen lanes, the R operations only
the even lanes and the I operations only the odd lanes, and the other lanes
keep their value. A full complex multiply-accumulate is therefore one R and one
I operation.

The second operand b is ``vb``, or with ``bc`` set a broadcast. For the real
operations every lane of b is lane ``lane[3:0]`` of ``vb``. For the complex
operations every complex lane of b is complex lane ``lane[2:0]`` of ``vb`` and
``lane[3]`` is ignored.

The complex operations write one lane of each pair and keep the other. CMULR
and CMULI do not read the lanes they replace, so an error in such a lane is
neither reported nor replayed, and the lane simply takes the new value. Every
other MAC operation except VMUL and ACLR reads all sixteen lanes of ``acc``.

Accumulation follows one overflow rule. Each lane sum (or difference) is
computed exactly and then saturated to the signed 40-bit range, -2^39 to
2^39 - 1. VMUL, CMULR and CMULI results always fit.

VRD reads accumulator ``acc`` and writes vector register ``vb``. For each
lane, the value is shifted right arithmetically by ``shift`` (0 to 39) with
convergent rounding at the shift position, then saturated to the signed 16-bit
range. With s = shift > 0, q = floor(acc / 2^s) and r = acc - q 2^s, the
rounded value is q + 1 when r > 2^(s-1), q + (q mod 2) when r = 2^(s-1),
and q otherwise. A shift of 0 is exact. VRD and ACLR ignore ``bc`` and
``lane``, and ACLR also ignores ``vb`` and ``shift``.

Vector ALU slot
---------------

Operand bits: ``vd[22:19] va[18:15] vb[14:11] rs[10:6] imm[5:0]``. The
scalar field ``rs`` is a source for VSEL, VBCAST and VINS, and a destination
for the compares, reductions and VEXT.

.. list-table::
   :header-rows: 1
   :widths: 8 10 82

   * - Opcode
     - Mnemonic
     - Operation (for every lane i)
   * - 0x00
     - NOP
     - None
   * - 0x01
     - VADD
     - vd[i] = va[i] + vb[i], wrapping
   * - 0x02
     - VSUB
     - vd[i] = va[i] - vb[i], wrapping
   * - 0x03
     - VADDS
     - vd[i] = sat16(va[i] + vb[i])
   * - 0x04
     - VSUBS
     - vd[i] = sat16(va[i] - vb[i])
   * - 0x05
     - VSLL
     - vd[i] = va[i] << imm[3:0]
   * - 0x06
     - VSRL
     - vd[i] = va[i] >> imm[3:0], zero fill
   * - 0x07
     - VSRA
     - vd[i] = va[i] >> imm[3:0], sign fill
   * - 0x08
     - VAND
     - vd[i] = va[i] & vb[i]
   * - 0x09
     - VOR
     - vd[i] = va[i] | vb[i]
   * - 0x0a
     - VXOR
     - vd[i] = va[i] ^ vb[i]
   * - 0x0b
     - VMIN
     - vd[i] = smaller of va[i], vb[i] (signed)
   * - 0x0c
     - VMAX
     - vd[i] = larger of va[i], vb[i] (signed)
   * - 0x10
     - VCMPEQ
     - rs bit i = (va[i] == vb[i]), bits 31:16 zero
   * - 0x11
     - VCMPLT
     - rs bit i = (va[i] < vb[i]) signed, bits 31:16 zero
   * - 0x12
     - VCMPLE
     - rs bit i = (va[i] <= vb[i]) signed, bits 31:16 zero
   * - 0x14
     - VSEL
     - vd[i] = rs[i] ? va[i] : vb[i]
   * - 0x18
     - VRSUM
     - rs = sum of the sixteen va lanes, sign-extended
   * - 0x19
     - VRMAX
     - rs = largest va lane (signed), sign-extended
   * - 0x1a
     - VRMIN
     - rs = smallest va lane (signed), sign-extended
   * - 0x1c
     - VSHUF
     - vd[i] = va[vb[i] & 15]
   * - 0x1d
     - VBCAST
     - vd[i] = rs[15:0]
   * - 0x1e
     - VEXT
     - rs = va[imm[3:0]], sign-extended
   * - 0x1f
     - VINS
     - vd = va with lane imm[3:0] replaced by rs[15:0]
   * - 0x20
     - VMOV
     - vd = va

The VA vector results count as one vector write, and the compares,
reductions and VEXT as one scalar write.

Encoding examples
-----------------

The assembler notation here is only for the examples (``v3[5]`` is a
broadcast of lane 5, ``v2*`` a conjugate, ``(r6)+4`` a post-modify).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Syllable
     - Hex
   * - ADDI r1, r2, -1 (alone in its bundle)
     - 0x88045fff
   * - LW r3, 8(r4) (first of two)
     - 0x228c8008
   * - VMAC a1, v2, v3[5] (second of two)
     - 0xc1247500
   * - LW r5, (r6)+4 on AGU 1
     - 0xb294d004
   * - LOOPI 0, 16, 3
     - 0x95820003
   * - VRD v4, a2, 15
     - 0xc540800f
   * - CMACI a0, v1, v2*
     - 0xc4024080
   * - VCMPLT r7, v1, v2
     - 0xe88091c0
   * - BNE r1, r2, -2
     - 0x90845ffe

Every example except the first LW has its stop bit set.

Control registers
-----------------

.. list-table::
   :header-rows: 1
   :widths: 7 13 9 71

   * - Index
     - Name
     - Access
     - Contents
   * - 0
     - STATUS
     - RW
     - bit 0 IE (interrupts enabled), bit 1 PIE (IE before trap entry)
   * - 1
     - EPC
     - RW
     - bits 14:2, PC of the trapped or interrupted bundle
   * - 2
     - CAUSE
     - RW
     - bit 31 interrupt, bits 4:0 cause code
   * - 3
     - TVEC
     - RW
     - bits 14:2, trap vector
   * - 4, 5, 6
     - LS0, LE0, LC0
     - RW
     - loop level 0 start and end (bits 14:2) and count (32 bits)
   * - 7, 8, 9
     - LS1, LE1, LC1
     - RW
     - loop level 1
   * - 10
     - AM0
     - RW
     - bits 1:0 AGU 0 mode, bits 7:4 bit-reverse width
   * - 11, 12
     - AB0, AL0
     - RW
     - AGU 0 circular base and length (32 bits)
   * - 13, 14, 15
     - AM1, AB1, AL1
     - RW
     - AGU 1
   * - 16
     - IRQEN
     - RW
     - bits 7:0 interrupt enables
   * - 17
     - IRQPEND
     - RO
     - bits 7:0 synchronized interrupt lines
   * - 18, 19, 20
     - ELOG_INFO, ELOG_ADDR, ELOG_PC
     - RO
     - error log, laid out as the APB registers of the same names
   * - 21, 22, 23
     - TREC_INFO, TREC_ADDR, TREC_PC
     - RO
     - trap error record, as the APB registers
   * - 24
     - CYCLE
     - RO
     - cycles while not halted (the APB CYCLES counter)
   * - 25
     - SCRATCH
     - RW
     - 32 bits for software

Bits not listed read as zero and ignore writes. Every control register resets
to zero.

Exceptions, interrupts and halt
-------------------------------

Every check on a bundle is resolved at commit, and the highest-ranked outcome
below is taken:

#. Parity mismatch in the bundle's pipeline copies, a PC that differs from
   the successor of the last committed bundle, or an MFC of a loop register
   that read it too early. The bundle and all younger ones are discarded and
   fetched again from the committed PC. Software sees nothing of this except
   the error log entry of a parity or PC mismatch.
#. An ECC error in a fetched word of the bundle.
#. An ECC error in an operand read (scalar, vector or accumulator) or a data
   read (load, or the check read of a sub-word store).
#. Illegal bundle.
#. Address exception.
#. TRAP.
#. A halt request, then a pending enabled interrupt. Both are taken before the
   bundle, which does not commit.
#. Otherwise the bundle commits.

ECC errors are ranked among themselves so that a correctable error which may
have caused others wins:

* Among fetched words, the first failing word in address order decides, and
  errors in later words of the bundle are ignored.
* A correctable error in a fetched word or in an operand read makes the
  bundle ignore its data-read errors, because a wrong address register could
  have sent the access anywhere.
* Among operand reads, an uncorrectable error ranks above a correctable one,
  and then the scalar file ranks above the vector file and the accumulators.
  Among data reads an uncorrectable error also ranks first.
* The error that ranks first is the one logged.

A correctable error is repaired and the bundle replays with no software
involvement and no trap. Software sees only the error log, ERRCNT and REPLAYS.
A bundle replays at most twice in a row, and a third correctable error before
it commits traps with cause ECC. An ECC error in a read whose value a forward
replaced is never raised.

Trap entry saves EPC = PC of the bundle and writes CAUSE, then sets PIE = IE,
IE = 0 and PC = TVEC. The bundle changes nothing else.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Cause
     - CAUSE value
     - Raised by
   * - ILLEGAL
     - 1
     - a bundle that breaks a legality rule
   * - ADDRESS
     - 2
     - an out-of-range or misaligned data access
   * - TRAP
     - 3
     - the TRAP instruction (``imm8`` is for the handler to read)
   * - ECC
     - 4
     - an uncorrectable error, or a third correctable error on one bundle
   * - interrupt
     - 0x80000000 + 16 + line
     - interrupt line 0 to 7

Eight level-sensitive interrupt lines are synchronized into IRQPEND. An
interrupt is taken before the bundle in C when IE is set and IRQEN & IRQPEND
is not zero. The lowest pending enabled line is taken first. EPC then holds
the PC of the bundle that did not commit, and RFT returns to it.

A trap or interrupt raised after trap entry and before the first bundle of the
handler has committed (STATUS bit IN_TRAP_ENTRY on APB) halts the core with
the fatal status and the error interrupt. Only reset leaves this state.

The committed PC and the control registers are held as SECDED code words.
They are checked in every cycle, also while halted. A correctable error in
them is corrected in place and logged. An uncorrectable one leaves no precise
state to return to, so it halts the core with the fatal status as well.

A halt request (APB CTRL.HALT, or ``halt_i`` high) stops the core between
bundles, with the committed PC at the bundle that did not commit. While a
replay is in progress, interrupts and halt requests wait until the replayed
bundle commits or traps.

Interlocks and timing
---------------------

Software sees no latency. Every hazard is resolved in hardware, and results
of a bundle are visible to the next bundle. Scalar, vector and accumulator
writes of in-flight bundles are forwarded. Write-after-write and
write-after-read need no stall, because all writes happen in program order at
commit.

The issue stage holds a bundle when a source is not yet produced. A result
becomes available in a given pipeline stage, and each operand is consumed in R
or in E1:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Producer
     - Available from
   * - LS post-modified pointer
     - E1
   * - SB ALU, MOVI, MOVHI, MFC, CALL and CALLR link
     - E2
   * - MUL, VA scalar result, VA vector result
     - E3
   * - Scalar load, VLD, VRD
     - C

Branch compare operands, the JR and CALLR register, the LOOP count, and the
base ``rb`` and index ``ri`` of every load and store are consumed in R. Every
other scalar and vector operand, MOVHI's ``rd`` and the store data ``rt``
included, is consumed in E1. Accumulators never stall, whatever the
distance. Between a producer and a consumer d bundles later (d = 1 is the
next bundle) the stall is:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Producer, consumer
     - d = 1
     - d = 2
     - d = 3
   * - E1 producer, R or E1 consumer
     - 0
     - 0
     - 0
   * - E2 producer, E1 consumer
     - 0
     - 0
     - 0
   * - E2 producer, R consumer
     - 1
     - 0
     - 0
   * - E3 producer, E1 consumer
     - 1
     - 0
     - 0
   * - E3 producer, R consumer
     - 2
     - 1
     - 0
   * - C producer, E1 consumer
     - 2
     - 1
     - 0
   * - C producer, R consumer
     - 3
     - 2
     - 1

In general the stall is max(0, A - U - d) cycles, with A = 1, 2, 3, 4 for
availability in E1, E2, E3, C and U = 0, 1 for consumption in R, E1. So an
address register stepped by post-modify can be used by the very next bundle,
and a chain of post-modify accesses on one pointer never stalls, whatever
its generator mode. An address register written by the SB ALU in the bundle
just before costs one cycle, and one loaded from memory costs three, two and
one cycles at d = 1, 2, 3. The increment of a post-modify access is an
immediate, and the generator registers AMk, ABk and ALk change only through
MTC, which is serializing, so no other operand of the address generator can
stall. Memory conflicts add cycles that depend on traffic and not on the
program.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cost in cycles
   * - Not-taken branch
     - 0
   * - Taken branch, J, CALL, JR, CALLR
     - 2
   * - LOOP or LOOPI setup
     - 2
   * - Loop-back
     - 0
   * - MTC, RFT, HALT, trap entry, interrupt, refetch
     - 8 (restart from commit)
   * - MFC of LS0 to LC1 within three cycles of a loop-register update
     - 8 (refetch)
   * - A bundle that starts before LEk and ends after it
     - at most 4

A taken transfer whose own operands are ready starts fetching its target
even while its bundle waits in R, for a memory conflict of the bundle before
it or for an operand of another slot, so the wait and the two cycles
overlap. After a wait of h cycles the transfer costs max(0, 2 - h) cycles.
A restart from commit acts one cycle after the decision, so the bundle after
an MTC issues nine cycles after the MTC.

SECDED code
-----------

Every stored word is a Hsiao SECDED code word. The data widths are K = 32
with R = 7 check bits (data TCM word, scalar register, 32-bit granule of a
vector register), K = 40 with R = 7 (accumulator lane) and K = 64 with R = 8
(program word). A code word is ``{check[R-1:0], data[K-1:0]}``.

Each data bit j has an R-bit column. The columns are the R-bit values of
weight 3 in increasing numeric order, followed, when those run out, by the
values of weight 5 in increasing order. Check bit i has column 1 << i. Check
bit i is the XOR of every data bit whose column has bit i set. The syndrome is
the stored check bits XOR the check bits recomputed from the received data.

* A zero syndrome is clean.
* A syndrome equal to a column is correctable, and the bit of that column is
  flipped.
* Any other syndrome is uncorrectable (an even weight is a double error, an
  odd weight matching no column is poison or a multiple error).

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - K
     - Columns of data bits 0 upward (hex)
   * - 32
     - 07 0b 0d 0e 13 15 16 19 1a 1c 23 25 26 29 2a 2c 31 32 34 38 43 45 46 49
       4a 4c 51 52 54 58 61 62
   * - 40
     - the 32 above, then 64 68 70 1f 2f 37 3b 3d
   * - 64
     - the 35 weight-3 values of 7 bits (07 to 70, as above), then 83 85 86
       89 8a 8c 91 92 94 98 a1 a2 a4 a8 b0 c1 c2 c4 c8 d0 e0, then 1f 2f 37
       3b 3d 3e 4f 57

A word that must be marked bad (see the poison rule in the interface
specification) is written with check = encode(data) XOR P. P is odd weight and
matches no column, so the word decodes as uncorrectable, and after any one
more bit flip its syndrome has even weight and is still uncorrectable.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - K
     - P
     - Choice
   * - 32
     - 0x64
     - first unused weight-3 value
   * - 40
     - 0x3e
     - first unused weight-5 value
   * - 64
     - 0x5b
     - first unused weight-5 value

Worked values for checking an implementation:

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - K
     - Data (hex)
     - Check bits (hex)
   * - 32
     - 00000001 / 12345678 / ffffffff
     - 07 / 07 / 03
   * - 40
     - 0000000001 / 123456789a / ffffffffff
     - 07 / 16 / 7e
   * - 64
     - 0000000000000001 / 0123456789abcdef / ffffffffffffffff
     - 07 / 42 / d8
