.equ OUT, 0x20000
.equ TABLE, 0x21000

; OPERANDS
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0+=16 | L1: ld.d r4, p0, 8
  L0: ld.d r6, p0+=16 | L1: ld.d r8, p0, 8

; UNSIGNED LOW HALVES (0x0000_8000 x 1)
{ A0: mul32 r20, r2, r3 o0>A1 | A1: mul32 r20, r2, r3 d0>A0 | A2: mul32 r21, r2, r3 uns1 uns2 o1>A3 | A3: mul32 r21, r2, r3 uns1 uns2 d1>A2 }
{ A0: mul32 r22, r4, r4 o2>A2 | A2: mul32 r22, r4, r4 d2>A0 | A1: mul32 r23, r4, r5 uns2 o3>A3 | A3: mul32 r23, r4, r5 uns2 d3>A1 }
{ A0: mul32 r24, r6, r6 q31 o4>A1 | A1: mul32 r24, r6, r6 q31 d4>A0 | A2: mul32 r25, r6, r7 q31 o5>A3 | A3: mul32 r25, r6, r7 q31 d5>A2 }

; CONSUMERS AT DISTANCE ONE TO FOUR
{ A0: mul32 r26, r8, r9 o6>A1 | A1: mul32 r26, r8, r9 d6>A0 }
{ A2: add r27, r26, r3 o7>A3 | A3: add r27, r26, r3 d7>A2 }
{ A0: mul32 r28, r8, r5 o8>A2 | A2: mul32 r28, r8, r5 d8>A0 }
  L0: lnop
{ A1: xor r29, r28, r9 o9>A3 | A3: xor r29, r28, r9 d9>A1 }
{ A0: mul32 r30, r9, r9 o10>A3 | A3: mul32 r30, r9, r9 d10>A0 }
  L0: lnop
  L1: lnop
{ A1: sub r31, r30, r2 o11>A2 | A2: sub r31, r30, r2 d11>A1 }
{ A0: mul32 r32, r5, r9 uns1 o12>A1 | A1: mul32 r32, r5, r9 uns1 d12>A0 }
  L0: lnop
  L1: lnop
  B: bnop
{ A2: or r33, r32, r3 o13>A3 | A3: or r33, r32, r3 d13>A2 }

; BACK-TO-BACK MAC32 ON ONE SLOT
{ A0: accw a0, r2 zero o14>A1 | A1: accw a0, r2 zero d14>A0 | A2: accw a1, r3 zero o15>A3 | A3: accw a1, r3 zero d15>A2 }
{ A0: mac32 a0, r8, r9 o0>A1 | A1: mac32 a0, r8, r9 d0>A0 | A2: mac32 a1, r6, r7 q31 o1>A3 | A3: mac32 a1, r6, r7 q31 d1>A2 }
{ A0: mac32 a0, r9, r9 neg o2>A1 | A1: mac32 a0, r9, r9 neg d2>A0 | A2: mac a1, r4, r5 o3>A3 | A3: mac a1, r4, r5 d3>A2 }
{ A0: mac32 a0, r5, r5 uns1 uns2 o4>A1 | A1: mac32 a0, r5, r5 uns1 uns2 d4>A0 | A2: cmulq r34, r4, r5 o5>A3 | A3: cmulq r34, r4, r5 d5>A2 }
{ A0: mac32 a0, r8, r5 o6>A1 | A1: mac32 a0, r8, r5 d6>A0 | A2: cmulq r35, r8, r9 uns1 o7>A3 | A3: cmulq r35, r8, r9 uns1 d7>A2 }
{ A0: accr r36, a0 o8>A1 | A1: accr r36, a0 d8>A0 | A2: accrh r37, a0 o9>A3 | A3: accrh r37, a0 d9>A2 }
{ A0: accr r38, a1 o10>A1 | A1: accr r38, a1 d10>A0 | A2: accrh r39, a1 o11>A3 | A3: accrh r39, a1 d11>A2 }

; SPLIT MAC32 PAIR, DUPLICATE FOUR BUNDLES LATE
  A2: mac32 a0, r9, r8 o12>A0
  L0: lnop
  L0: lnop
  L0: lnop
  A0: mac32 a0, r9, r8 d12>A2
{ A1: accr r40, a0 o13>A3 | A3: accr r40, a0 d13>A1 | A0: accrh r41, a0 o14>A2 | A2: accrh r41, a0 d14>A0 }

; RESULTS
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=8
  B: halt

.org TABLE
.word 0x00008000, 0x00000001
.word 0xffffffff, 0x80000000
.word 0x80000000, 0x7fffffff
.word 0x12345678, 0xfedcba98
