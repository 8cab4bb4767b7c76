Arithmetic operations
=====================

Each arithmetic slot holds an ALU, a barrel shifter and two MAC lanes. A MAC
lane is a 17 x 17 signed multiplier whose operands are 16-bit lane values,
sign-extended or zero-extended by the ctl bits, so one lane serves signed,
unsigned and mixed 16 x 16 products. The two lanes together perform a 32 x 32
product or a complex product in two passes. This note gives the exact result
and saturation flag of every arithmetic opcode of :doc:`isa` for the shipped
build (32-bit registers, 40-bit accumulators).

Operands and notation
---------------------

We call the operands s1, s2 and s3 (registers src1, src2 and src3, with s2
replaced by the sign-extended 18-bit immediate when imm is set) and acc (the
accumulator the opcode names). All arithmetic below is on exact integers.

- A register value splits into two 16-bit lanes: lo (bits 15:0) and hi
  (bits 31:16). For a packed complex value, lo is the real part and hi the
  imaginary part.
- sx(v) reads v as two's complement, ux(v) as unsigned.
- sat(x, w) clamps x to the w-bit signed range [-2^(w-1), 2^(w-1) - 1].
  Whenever sat changes its argument, the operation sets the saturation flag.
- wrap(x, w) keeps the low w bits of x.
- floor is rounding toward minus infinity, so x >> n below is floor(x / 2^n).

A register receives the low 32 bits of the integer given for its result, and
an accumulator receives a 40-bit two's complement value.

ALU
---

The ALU ignores ctl. Lane operations apply their rule to lo and hi
separately and never carry between lanes. In their rows, u and v stand for
one lane of s1 and the same lane of s2.

=======  =============================================================
Opcode   Result
=======  =============================================================
ADD      wrap(s1 + s2, 32)
SUB      wrap(s1 - s2, 32)
ADDS     sat(sx(s1) + sx(s2), 32)
SUBS     sat(sx(s1) - sx(s2), 32)
AND      s1 & s2
OR       s1 | s2
XOR      s1 ^ s2
ANDN     s1 & ~s2
CMPEQ    1 if s1 = s2, else 0
CMPLT    1 if sx(s1) < sx(s2), else 0
CMPLTU   1 if ux(s1) < ux(s2), else 0
MIN      the smaller of sx(s1) and sx(s2)
MAX      the larger of sx(s1) and sx(s2)
MINU     the smaller of ux(s1) and ux(s2)
MAXU     the larger of ux(s1) and ux(s2)
ABS      wrap(abs(sx(s1)), 32), so ABS of 0x8000_0000 is 0x8000_0000
ABSS     sat(abs(sx(s1)), 32), so ABSS of 0x8000_0000 is 0x7fff_ffff
SEL      s1 if s3 is not zero, else s2
ADD2     wrap(u + v, 16)
SUB2     wrap(u - v, 16)
ADDS2    sat(sx(u) + sx(v), 16)
SUBS2    sat(sx(u) - sx(v), 16)
LUI      s2 bits 15:0 placed in bits 31:16, bits 15:0 zero
=======  =============================================================

A lane operation sets the flag when either lane saturates.

Shifter
-------

The shift amount n is s2 bits 4:0 for the 32-bit shifts and s2 bits 3:0
for the lane shifts, which shift both lanes by the same n (u is one lane of
s1). The other bits of s2 are ignored, and so is ctl.

=======  =============================================================
Opcode   Result
=======  =============================================================
SLL      wrap(s1 * 2^n, 32)
SRL      ux(s1) >> n
SRA      sx(s1) >> n
ROR      s1 rotated right by n bits
SLLS     sat(sx(s1) * 2^n, 32)
SLL2     wrap(u * 2^n, 16)
SRL2     ux(u) >> n
SRA2     sx(u) >> n
SLLS2    sat(sx(u) * 2^n, 16)
CLS      number of bits below bit 31 that equal bit 31, counted from
         bit 30 down to the first that differs (0 to 31, 31 for 0 and
         for 0xffff_ffff)
CLZ      number of leading zero bits (0 to 32, 32 for 0)
=======  =============================================================

MAC class
---------

Control bits
~~~~~~~~~~~~

The lane products use the ctl bits of nd_pkg as follows.

=========  ========  =====================================================
ctl bit    Name      Effect
=========  ========  =====================================================
0          CtlUns1   lanes of s1 are unsigned (MAC32, MUL32, ACCW: all of s1)
1          CtlUns2   lanes of s2 are unsigned (MAC32, MUL32: all of s2)
2          CtlNeg    accumulating ops subtract the term
3          CtlZero   accumulating ops start from 0 instead of acc
4          CtlQ31    MAC32 and MUL32 take the Q31 product
=========  ========  =====================================================

CtlUns1 and CtlUns2 apply to every opcode that multiplies, the complex and
Q15 ones included. CtlNeg and CtlZero apply only to the accumulating
opcodes (MAC, MAC2S, CMACR, CMACI, MAC32 and ACCW) and CtlQ31 only to MAC32
and MUL32. An opcode ignores the ctl bits that do not apply to it.

For a lane value v of s1, e1(v) is ux(v) when CtlUns1 is set and sx(v)
otherwise. e2(v) is the same for s2 under CtlUns2. The lane products are
named after their lanes, for example p(lo, hi) = e1(s1.lo) * e2(s2.hi).

Accumulation
~~~~~~~~~~~~

An accumulating opcode computes a term t and writes

  acc' = sat(base + t, 40) when CtlNeg is clear, or sat(base - t, 40) when
  it is set, with base = 0 when CtlZero is set and sx(acc) otherwise.

The sum is exact before the clamp, so accumulation saturates at 40 bits and
never wraps. Clamping sets the saturation flag. Products are integer: a Q15 x
Q15 MAC leaves a Q30 value in the accumulator, and EXTR brings it back to Q15.

Q15 rounding
~~~~~~~~~~~~

q15(x) = sat((x + 2^14) >> 15, 16), which is round-half-up of x / 2^15
followed by 16-bit saturation. The only product that saturates with signed
operands is 0x8000 x 0x8000, which gives 0x7fff.

32 x 32 products
~~~~~~~~~~~~~~~~

P = e1(s1) * e2(s2), where e1 and e2 read all 32 bits of the operand
(unsigned under CtlUns1 or CtlUns2). P is exact and needs up to
64 bits. With CtlQ31 set, the Q31 product is Pq = (P + 2^30) >> 31, which
rounds half up.

Results
~~~~~~~

=======  ===============================================================
Opcode   Result
=======  ===============================================================
MUL      wrap(p(lo, lo), 32)
MUL2Q    lo = q15(p(lo, lo)), hi = q15(p(hi, hi))
CMULQ    lo = q15(p(lo, lo) - p(hi, hi)), hi = q15(p(lo, hi) + p(hi, lo))
MAC      acc' with t = p(lo, lo)
MAC2S    acc' with t = p(lo, lo) + p(hi, hi)
CMACR    acc' with t = p(lo, lo) - p(hi, hi)
CMACI    acc' with t = p(lo, hi) + p(hi, lo)
MAC32    acc' with t = P, or t = Pq under CtlQ31
MUL32    wrap(P, 32), or sat(Pq, 32) under CtlQ31
ACCW     acc' with t = e1(s1), the whole 32-bit s1
ACCR     acc bits 31:0
ACCRH    acc bits 39:32, sign-extended to 32 bits
EXTR     below
=======  ===============================================================

MUL2Q and CMULQ set the flag when either lane saturates. MUL, ACCR and ACCRH
never set it. MUL32 sets it only under CtlQ31 (0x8000_0000 x 0x8000_0000
gives 0x7fff_ffff). ACCW with CtlZero set and CtlNeg clear loads the
accumulator with s1.

A 40-bit accumulator can be restored from its two halves without new
opcodes: ACCW with CtlZero and CtlUns1 loads bits 31:0, then MAC32 with
s1 = guard << 16 and s2 = 0x0001_0000 adds guard * 2^32.

EXTR
~~~~

EXTR reads the accumulator named in src1. The shift amount n is the value of
the src2 field itself (0 to 63, not a register), and the ctl field selects
rounding (bits 1:0) and saturation (bits 3:2). With v = sx(acc) / 2^n:

======  =================  =====================================
Value   Rounding           Rounded value r
======  =================  =====================================
0       truncate           floor(v)
1       round-half-up      floor(v + 1/2)
2       convergent         nearest integer to v, ties to even
3       as 0               floor(v)
======  =================  =====================================

======  ===========  ===============================================
Value   Saturation   Result
======  ===========  ===============================================
0       none         wrap(r, 32)
1       Q31          sat(r, 32)
2       Q15          sat(r, 16), sign-extended to 32 bits
3       as 0         wrap(r, 32)
======  ===========  ===============================================

Only saturation modes 1 and 2 can set the flag. A Q30 sum of Q15 products
comes back to Q15 with n = 15, rounding 1 or 2 and saturation 2. Amounts of 40
and more leave r at 0, or at -1 under truncation of a negative acc.

FMA
---

Slots A0, A1 and A2 each hold one FMA (nd_fma) for the floating-point
opcodes of :doc:`isa`. Every opcode goes through the same fused datapath
as a * b + c. FADD and FSUB take b = 1.0 and c = s2 or -s2, FMUL takes a
zero addend that does not take part in the sign of a zero result, and the
negating opcodes flip the sign of the product or the addend. The datapath
is pipelined over E1 to E4 and takes one syllable per cycle.

=====  ==================================================================
Stage  Work
=====  ==================================================================
E1     unpack and classify the operands, 24 x 24 partial products reduced
       by full adders to a sum and a carry word, alignment distance, NaN,
       infinity and zero-product results
E2     carry-propagate add of the product, addend aligned against it in a
       99-bit frame, bits shifted out below the frame kept as a sticky bit
E3     sum and both differences in three prefix adders, the one with the
       right sign selected, leading-zero count, shift limit at the
       subnormal boundary
E4     normalize, round, overflow, pack, flags
=====  ==================================================================

The frame holds 25 bits below the product, so an addend that leaves the
frame is always less than a quarter of the product and only its sticky bit
matters. Subnormal operands are not normalized before the multiplier. The
frame is wide enough for the unnormalized product, and E4 shifts by the
leading-zero count limited to the subnormal boundary. The modules are
nd_fma (E1 and the stage registers), nd_fma_class, nd_fma_mul, nd_fma_align,
nd_fma_add with nd_fma_adder and nd_fma_lzc, and nd_fma_round.

The result is registered at C, so the FMA has a latency of 4: a consumer
may issue in the fourth bundle after the FMA, as after MAC32, and reads the
result through the bypass from C.

Status flags
------------

Every operation returns an 8-bit flag vector that takes part in the pair
compare. Bit 0 is the saturation flag of the integer operations above, and
bits 7:3 are the floating-point flags. Every other bit is zero. The commit
unit ORs the flags of every committed bundle into the sticky CSR FLAGS.

====  ====  ===========================================================
Bit   Name  Raised by the FMA when
====  ====  ===========================================================
3     NX    the rounded result differs from the exact one, overflow
            included
4     UF    the result is tiny after rounding and inexact
5     OF    the rounded result with an unbounded exponent exceeds the
            largest finite value
6     DZ    never
7     NV    invalid operation, the result is the canonical NaN
====  ====  ===========================================================

An integer operation leaves bits 7:1 zero and an FMA leaves bits 2:0 zero.
NaN, infinity and exact results raise no flag besides NV.

Opcode 0x1f, like the unassigned opcodes 0x2b to 0x2f and 0x3d to 0x3f, is
illegal. The slot returns zero with clear flags for it, but no such result
commits.

Slot timing
-----------

======================================  ========  ======================
Operations                              Latency   Issue interval
======================================  ========  ======================
ALU, shifter                            1         1
MAC class with 16-bit lanes             3         1
CMULQ                                   3         2
MAC32, MUL32                            4         2
FMA class (A0 to A2)                    4         1
======================================  ========  ======================

CMULQ, MAC32 and MUL32 use both lanes in two consecutive cycles, once with
the syllable in E1 and once with it in E2. The issue interlock holds a
MAC-class syllable for the same slot in D for one cycle behind them, so
programs need not space them.

Fault injection
---------------

Every operator drives its output through a net named result, so a stuck-at
or a one-cycle flip can be forced on it. The nets below are inside each
nd_aslot instance, and each carries the value of the syllable in E1 unless
the table names another stage.

============================  =====  ======================================
Net                           Bits   Contents
============================  =====  ======================================
u_alu.result                  32     ALU result
u_shifter.result              32     shifter result
g_lane[0].u_mac_lane.result   34     lane 0 product, signed
g_lane[1].u_mac_lane.result   34     lane 1 product, signed
mac_result                    40     MAC-class result, of the syllable in
                                     E3
long_result                   40     MAC32 and MUL32 result, of the
                                     syllable in E4
g_fma.u_fma.result            32     FMA result, of the syllable in E4
g_fma.u_fma.flags             8      FMA flags, of the syllable in E4
============================  =====  ======================================

In the cycle after CMULQ, MAC32 or MUL32 leaves E1, the lanes compute its
second pass, so a value forced on a lane net then reaches that syllable in E2
rather than the one in E1. The FMA nets carry the rounded result and the
flags of the syllable in E4, before the C register, in the bit positions of
the compared flags (inexact 3, underflow 4, overflow 5, invalid 7). A3 has
no FMA nets. In the proof build the ALU, shifter and FMA result nets are 8
bits, the lane nets 10 bits and the MAC result nets 16 bits.

The two MAC result nets carry what the slot delivers toward the compare
and the write-back for a MAC-class syllable, after the accumulator adder,
extraction, rounding and saturation. The one-pass opcodes are final in E3
on mac_result, and MAC32 and MUL32 in E4 on long_result. The saturation
flag has no net of its own. An ALU or shifter result passes E3 and E4
beside these nets, so a value forced on them reaches MAC-class syllables
only.

A value held on a lane net replaces that lane's product in every pass. The
lanes form these products, in the notation of Control bits, and the
opcode then sums, rounds and saturates them as in Results:

==============================  =========================  =========================
Opcode                          Lane 0                     Lane 1
==============================  =========================  =========================
MUL, MAC                        p(lo, lo)                  not used
MUL2Q, MAC2S, CMACR             p(lo, lo)                  p(hi, hi)
CMACI                           p(lo, hi)                  p(hi, lo)
CMULQ, first pass               p(lo, lo)                  p(hi, hi)
CMULQ, second pass              p(lo, hi)                  p(hi, lo)
MAC32, MUL32, first pass        ux(s1.lo) * ux(s2.lo)      e1(s1.hi) * ux(s2.lo)
MAC32, MUL32, second pass       ux(s1.lo) * e2(s2.hi)      e1(s1.hi) * e2(s2.hi)
==============================  =========================  =========================

For MAC32 and MUL32 the four products are added with weights 1, 2^16, 2^16
and 2^32 (first pass lane 0 and lane 1, then second pass lane 0 and lane 1)
in a 66-bit sum that also holds 2^30 under CtlQ31, and that sum is P, or
Pq after the arithmetic shift right by 31.

Proof build
-----------

The proof build scales every width with Xlen = 8. Lanes are 4 bits (lo is
bits 3:0, hi bits 7:4) and the lane multipliers 5 x 5. Accumulators are 16
bits, of which bits 15:8 are the guard bits read by ACCRH. Every 32 above
becomes 8, 16 becomes 4 and 40 becomes 16. Q15 becomes Q3, with q15(x) =
sat((x + 4) >> 3, 4), and Q31 becomes Q7, with Pq = (P + 2^6) >> 7. Shift
amounts are s2 bits 2:0 (bits 1:0 for lane shifts), LUI places s2 bits 3:0 in
bits 7:4, and the accumulator restore uses MAC32 with s1 = guard << 4 and
s2 = 0x10. The EXTR
amount field is unchanged, and amounts of 16 and more behave as 40 does in
the shipped build.

The FMA of the proof build uses a 1-4-3 format of the same structure: sign
in bit 7, a 4-bit exponent with bias 7 and 3 fraction bits, so the
significand has 4 bits, the largest finite value is 0x77 (240), the
smallest subnormal 0x01 (2^-9) and the canonical NaN 0x7c. Tininess is
below 2^-6, and every other rule is unchanged.

Unit test
---------

The unit test in dv/unit/aslot checks one nd_aslot against a Python
reference written from this note. gen.py writes about 10,700 vectors per
build into a build folder: 200 random operand sets per opcode with random
ctl bits, plus the corners (full-scale Q15 and Q31 products, 32 x 32
operands with low halves 0x8000 and 0xffff under every sign control,
accumulator and lane saturation edges, rounding ties for both rounding
modes, EXTR amounts up to 63, shifts by 0, 15, 16 and 31). The testbench
issues them back to back with random bubbles, holds at C and holds at E1,
and checks every result and ready bit at the stage where it becomes final
and again at C. It also forces each operator's result net and checks that
the forced value reaches the slot output. The run ends with the line
"N passed, M failed".

The FMA has a unit test of its own in dv/unit/fma, run by make unit-fma.
gen.py takes the expected result and flags of every binary32 vector from
SoftFloat (the softfloatpy package), set to detect tininess after rounding,
and turns every NaN result into the canonical NaN. For each of the four
rounding modes it writes about 13,000 directed vectors (every triple of 20
special values, exact cancellation, ties and near ties with normal and
subnormal results, sums on either side of the smallest normal and of the
overflow threshold) and 100,000 random ones, weighted toward cancellation,
subnormal results, overflow and subnormal operands. Every 50th binary32
vector is also checked against an exact rational reference in fp_ref.py,
and gen.py stops if the two disagree. That reference gives the vectors of
the 1-4-3 format for make unit-fma_proof: every FMA triple of 17 special
values and 30,000 random vectors per mode. The testbench streams the
vectors through nd_fma with random holds and bubbles and compares result
and flags at E4 in every cycle. Each run takes about a minute, almost all
of it in gen.py, which writes both formats each time. The simulation itself
takes a few seconds. The slot test above adds 200 random syllables per FMA
opcode, checked at C.

The test is run by generating the vectors with
``python3 dv/unit/aslot/gen.py build/aslot`` and then simulating top
tb_aslot from the file list dv/unit/aslot/tb.f with +OUTDIR=build/aslot. The
proof build uses top tb_aslot_proof and dv/unit/aslot/tb_aslot_proof.f. The
vectors do not depend on each other, so accumulator chains through the
bypass are left to the core tests.
