Instruction set
===============

Naha-DSP issues one bundle per cycle. A bundle is one to seven 48-bit
syllables stored back to back in the ITCM, and the last syllable of a
bundle has its stop bit set. Every syllable names the slot that executes
it, and a bundle holds at most one syllable per slot. There are eight
slots (four arithmetic, three load-store and the branch slot), so a bundle
always leaves at least one slot empty. A bundle may start at any 16-bit
parcel and may cross a 256-bit fetch line. Bundle PCs are byte addresses
with bit 0 clear. Syllables are little-endian: parcel 0 of a syllable
holds bits 15:0, parcel 2 holds bits 47:32.

The register file has 64 registers of 32 bits (r0 to r63). r0 reads as
zero and writes to it are discarded. It has 16 read ports and 8 write
ports: three reads and one write per arithmetic slot, one 64-bit
register-pair read (store data) and one 64-bit pair write (load data) per
load-store slot, and one read and one write for the B slot. There are
eight 40-bit accumulators (a0 to a7), eight pointer registers (P0 to P7)
with modifiers (M0 to M7), and a circular base (B0 to B7) and length (L0
to L7) per pointer. After reset every register, accumulator and
pointer-file register reads zero.

Common fields
-------------

=========  ======  =====================================================
Bits       Field   Meaning
=========  ======  =====================================================
47         stop    last syllable of the bundle
46:44      slot    0 to 3 arithmetic A0 to A3, 4 and 5 load-store L0 and
                   L1, 6 branch slot B, 7 load-store L2
43:38      opcode  per slot class, opcode 0 is illegal in every class
=========  ======  =====================================================

A bundle is illegal when two syllables name the same slot, when a syllable
names an arithmetic slot that the build does not have, or uses an opcode
that its class does not define, or when a reserved field is not zero. A
bundle is also illegal when seven syllables follow one another without a
stop bit, and when two of its syllables write the same register or the
same accumulator, unless they are the two members of a same-bundle pair.
An illegal bundle raises the illegal-syllable exception at C and nothing
of it commits. An all-zero syllable is illegal, so uninitialised memory
traps.

Arithmetic syllables
--------------------

=========  ========  ===================================================
Bits       Field     Meaning
=========  ========  ===================================================
37:32      dst       destination register, or accumulator in bits 34:32
31:26      src1      first source register, or accumulator in bits 28:26
25         imm       bits 24:7 hold an 18-bit immediate instead of src2,
                     src3 and ctl
24:19      src2      second source register
18:13      src3      third source register
12:7       ctl       operation control, per opcode
6          mod       0 for the original of a pair, 1 for its duplicate
5:2        RefReg    temporary register file entry of the pair
1:0        RefFU     arithmetic slot of the partner
=========  ========  ===================================================

With imm set, the second operand is the immediate sign-extended to 32 bits,
and src3 and ctl read as zero. Only ALU and shifter opcodes accept an
immediate, and LUI requires it. Register fields that name a register the
build does not have (r8 and up in the proof build) are illegal. The exact
results of every arithmetic opcode are given in :doc:`arith`.

=======  ======  =====  ==================================================
Opcode   Name    Class  Result
=======  ======  =====  ==================================================
0x01     ADD     ALU    s1 + s2
0x02     SUB     ALU    s1 - s2
0x03     ADDS    ALU    s1 + s2 saturated to 32 bits
0x04     SUBS    ALU    s1 - s2 saturated to 32 bits
0x05     AND     ALU    s1 & s2
0x06     OR      ALU    s1 | s2
0x07     XOR     ALU    s1 ^ s2
0x08     ANDN    ALU    s1 & ~s2
0x09     CMPEQ   ALU    1 if s1 == s2, else 0
0x0a     CMPLT   ALU    1 if s1 < s2 signed
0x0b     CMPLTU  ALU    1 if s1 < s2 unsigned
0x0c     MIN     ALU    signed minimum
0x0d     MAX     ALU    signed maximum
0x0e     MINU    ALU    unsigned minimum
0x0f     MAXU    ALU    unsigned maximum
0x10     ABS     ALU    absolute value of s1, wrapping
0x11     ABSS    ALU    absolute value of s1, saturating
0x12     SEL     ALU    s3 != 0 ? s1 : s2
0x13     ADD2    ALU    two 16-bit lane sums
0x14     SUB2    ALU    two 16-bit lane differences
0x15     ADDS2   ALU    two 16-bit lane sums, saturating
0x16     SUBS2   ALU    two 16-bit lane differences, saturating
0x17     LUI     ALU    imm[15:0] << 16
0x18     FMADD   FMA    s1 * s2 + s3, binary32, one rounding
0x19     FMSUB   FMA    s1 * s2 - s3, one rounding
0x1a     FNMSUB  FMA    -(s1 * s2) + s3, one rounding
0x1b     FNMADD  FMA    -(s1 * s2) - s3, one rounding
0x1c     FADD    FMA    s1 + s2
0x1d     FSUB    FMA    s1 - s2
0x1e     FMUL    FMA    s1 * s2
0x20     SLL     SHF    logical left shift
0x21     SRL     SHF    logical right shift
0x22     SRA     SHF    arithmetic right shift
0x23     ROR     SHF    rotate right
0x24     SLLS    SHF    saturating left shift
0x25     SLL2    SHF    two 16-bit lanes, logical left
0x26     SRL2    SHF    two 16-bit lanes, logical right
0x27     SRA2    SHF    two 16-bit lanes, arithmetic right
0x28     SLLS2   SHF    two 16-bit lanes, saturating left
0x29     CLS     SHF    redundant sign bits of s1
0x2a     CLZ     SHF    leading zeros of s1
0x30     MUL     MAC    lane product to a register
0x31     MUL2Q   MAC    two Q15 lane products, rounded and saturated
0x32     CMULQ   MAC    complex Q15 product, rounded and saturated
0x33     MAC     MAC    accumulate the low-lane product
0x34     MAC2S   MAC    accumulate the sum of both lane products
0x35     CMACR   MAC    accumulate the real part of a complex product
0x36     CMACI   MAC    accumulate the imaginary part of a complex product
0x37     MAC32   MAC    accumulate a 32x32 product
0x38     MUL32   MAC    32x32 product to a register
0x39     ACCW    MAC    accumulator from a register
0x3a     ACCR    MAC    accumulator bits 31:0 to a register
0x3b     ACCRH   MAC    accumulator guard bits to a register
0x3c     EXTR    MAC    accumulator shifted, rounded and saturated
=======  ======  =====  ==================================================

Operations of the MAC class that accumulate (MAC, MAC2S, CMACR, CMACI,
MAC32 and ACCW) name their accumulator in dst and read that accumulator as
their addend. ACCR, ACCRH and EXTR name their accumulator in src1.

Every arithmetic operation is executed twice, once as an original (mod = 0)
and once as a duplicate (mod = 1) on another arithmetic slot. The pair rules
are in :doc:`pairs`.

Floating-point operations
~~~~~~~~~~~~~~~~~~~~~~~~~

The FMA class works on IEEE 754 binary32 values held in registers. Its
opcodes read their operands from src1, src2 and src3 (FADD, FSUB and FMUL
do not read src3), and an immediate makes the syllable illegal. The result
is the exact value of the expression, rounded once. FMUL returns the
product with its own sign also when it is zero. Opcode 0x1f stays illegal.
Only A0, A1 and A2 hold an FMA, so an FMA syllable on A3 is illegal.

Bits 2:0 of ctl select the rounding mode, and bits 5:3 are ignored.

=====  =====================================================
frm    Rounding
=====  =====================================================
0      RNE, to nearest, ties to even
1      RTZ, toward zero
2      RDN, toward minus infinity
3      RUP, toward plus infinity
7      dynamic, the mode in CSR FRM bits 1:0
=====  =====================================================

Values 4 to 6 make the syllable illegal. Decode reads FRM for frm 7, so
the two members of a split pair that use it must not have a write of FRM
between them, or they round differently and mismatch. Subnormal operands and results
keep their full precision and are never flushed to zero. Infinities, signed
zeros and the invalid operations (zero times infinity, also with a quiet NaN
addend, the difference of two infinities, and any signalling NaN operand)
follow IEEE 754. Every NaN result is the canonical quiet NaN 0x7fc0_0000,
whatever the NaN operands were. An exact zero sum of two nonzero terms
(the product and the addend, or s1 and s2) is +0, or -0 under RDN.

Tininess is detected after rounding: a result is tiny when rounding it to
24 bits with an unbounded exponent gives a magnitude below 2^-126. The
underflow flag is raised when the result is tiny and inexact, so an exact
subnormal result raises no flag. Overflow returns infinity under RNE, and
under RTZ, RDN and RUP infinity or the largest finite value of the sign,
whichever the rounding direction gives, with the overflow and inexact flags.
The flags are in :doc:`arith`.

Load-store syllables
--------------------

L0, L1 and L2 take the same syllables and are equal in every respect. The
assembler names them l0, l1 and l2. Slot code 7 was illegal in release
1.0, so code written for two load-store slots runs unchanged.

=========  ==========  ================================================
Bits       Field       Meaning
=========  ==========  ================================================
37:32      reg         load destination or store source (LD, ST, PGET,
                       PSET)
31:29      ptr         pointer register (LD, ST)
28:27      size        0 byte, 1 halfword, 2 word, 3 doubleword
26         uns         zero-extend a byte or halfword load
25:24      amode       addressing mode, below
23         circ        wrap the post-increment into the circular buffer
22:20      mod         modifier register (amode 2 and 3)
19:16      reserved    zero
15:0       offset      signed byte offset (amode 0 and 1)
31:30      kind        PSET and PGET: 0 P, 1 M, 2 B, 3 L
29:27      index       PSET and PGET: register number of that kind
37:36      kind        PSETI
35:33      index       PSETI
31:0       imm32       PSETI value
=========  ==========  ================================================

======  ======  ==========================================================
Opcode  Name    Operation
======  ======  ==========================================================
0x01    LD      load size bytes from the effective address
0x02    ST      store size bytes to the effective address
0x03    PSET    kind[index] = reg
0x04    PSETI   kind[index] = imm32
0x05    PGET    reg = kind[index]
0x06    LNOP    nothing
======  ======  ==========================================================

======  ================  =========================  ====================
amode   Name              Effective address          Pointer update
======  ================  =========================  ====================
0       offset            P + offset                 none
1       post-increment    P                          P = P + offset
2       post-modify       P                          P = P + M
3       indexed           P + M                      none
======  ================  =========================  ====================

With circ set and L[ptr] not zero, the updated pointer wraps into the buffer
that starts at B[ptr] and holds L[ptr] bytes: a result at or above B + L has L
subtracted, and a result below B has L added. The increment must be smaller
than L in magnitude. With L[ptr] zero, or circ clear, the update is linear.
Fields that an opcode does not use must be zero.

A doubleword load writes reg (bits 31:0) and reg + 1 (bits 63:32), and a
doubleword store reads the same pair, so reg must be even, and an odd reg
makes the syllable illegal. Loads of a byte or
a halfword are sign-extended unless uns is set. Memory is little-endian.
In the proof build a load keeps the low Xlen bits of the extended value.
A doubleword load keeps bits 7:0 of each word. A store and PSET take the
register zero-extended, and PGET keeps the low Xlen bits.

The effective address must be naturally aligned, or the misaligned exception
is raised. A load or store to the ITCM window raises the access exception.
Addresses in the DTCM window are served by the DTCM, every other address by
the AXI master. At most one syllable of a bundle may address the AXI master.
When two or three load-store syllables of a bundle do, the bundle raises the
access exception with TVAL the address of the lowest of those slots, and
none of them goes out on the bus.

A bundle in which two load-store syllables write the same pointer-file
register (post-increment or post-modify of the same pointer, or PSET and
PSETI of the same kind and index) is illegal. When two or three syllables of
a bundle store to the same byte, the byte of the highest load-store slot is
kept (L2 over L1 over L0). A load in the same bundle as a store to the same
bytes reads the value from before the bundle.

The address of every LD and ST is generated twice, in two different
load-store slots, and a mismatch is voted like an arithmetic mismatch (see
:doc:`memory` and :doc:`pairs`). The syllable has no field for it.

Branch-slot syllables
---------------------

=========  ==========  ================================================
Bits       Field       Meaning
=========  ==========  ================================================
37:35      cond        BR: condition on rs, below
37         loop        LOOP: 0 for loop 0 (outer), 1 for loop 1 (inner)
36         byreg       LOOP: the count comes from rs
34:29      rs / rd     source (BR, JR, CALLR, CSRW, LOOP) or destination
                       (CALL, CALLR, CSRR)
28:23      rs          CALLR: target register
27:16      end         LOOP: parcels from the LOOP bundle to the start of
                       the last bundle of the body
15:0       count       LOOP: iteration count when byreg is clear
23:0       offset      BR, CALL: signed parcel offset from the bundle PC
11:0       csr         CSRR, CSRW: CSR address
15:0       code        TRAP: code placed in TVAL
2:0        depth       TRFDROP: trap depth whose open pairs are discarded
=========  ==========  ================================================

======  ========  ========================================================
Opcode  Name      Operation
======  ========  ========================================================
0x01    BR        if cond(rs): next = PC + 2 * offset
0x02    JR        next = rs with bit 0 cleared
0x03    CALL      rd = fall-through PC, next = PC + 2 * offset
0x04    CALLR     rd = fall-through PC, next = rs with bit 0 cleared
0x05    LOOP      set up a hardware loop, below
0x06    CSRR      rd = CSR
0x07    CSRW      CSR = rs, then fetch restarts at the fall-through PC
0x08    RTE       return from a trap
0x09    SYNC      fetch restarts at the fall-through PC
0x0a    HALT      stop issuing after this bundle
0x0b    TRAP      raise the trap exception
0x0c    TRFDROP   discard the open pairs of a trap depth
0x0d    BNOP      nothing
======  ========  ========================================================

=====  ======  ================
cond   Name    Taken when
=====  ======  ================
0      AL      always
1      EQZ     rs == 0
2      NEZ     rs != 0
3      LTZ     rs < 0
4      GEZ     rs >= 0
5      GTZ     rs > 0
6      LEZ     rs <= 0
=====  ======  ================

The fall-through PC is the bundle PC plus six bytes per syllable. A BR with
cond AL and rs other than r0 is illegal.

LOOP n sets the start of loop n to the fall-through PC, its end to
PC + 2 * end and its count to count or rs[15:0]. When fetch leaves the bundle
that starts at the end address of an active loop whose count is above one,
the next bundle is the loop start and the count is decremented. When the count
is one, it becomes zero, the loop is inactive and fetch falls through. A
count of zero is taken as one. Loop 1 is checked first, so both loops may end
on the same bundle. A taken branch in the last bundle of a body wins over the
loop-back, and the count is still decremented. Loop state is visible in CSRs
LS, LE and LC and is saved by no hardware on a trap.

B-slot operands (rs of BR, JR, CALLR, LOOP and CSRW) are read only after
their producers have committed, so a branch may stall in D for a few cycles
after the instruction that computes its condition.

Pairs and the temporary register file
-------------------------------------

See :doc:`pairs`.

Traps and CSRs
--------------

See :doc:`traps`.
