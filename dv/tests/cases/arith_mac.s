.equ OUT, 0x20000
.equ TABLE, 0x21000

; OPERANDS
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0+=16 | L1: ld.d r4, p0, 8
  L0: ld.d r6, p0+=16 | L1: ld.d r8, p0, 8
  L0: ld.d r10, p0+=16 | L1: ld.d r12, p0, 8
  L0: ld.d r14, p0+=16 | L1: ld.d r16, p0, 8

; REGISTER PRODUCTS
{ A0: mul r20, r8, r9 o0>A1
  A1: mul r20, r8, r9 d0>A0
  A2: mul r21, r6, r6 o1>A3
  A3: mul r21, r6, r6 d1>A2 }
{ A1: mul r22, r10, r14 o2>A2
  A2: mul r22, r10, r14 d2>A1
  A3: mul r23, r16, r7 o3>A0
  A0: mul r23, r16, r7 d3>A3 }
{ A0: mul r24, r15, r15 o4>A2
  A2: mul r24, r15, r15 d4>A0
  A1: mul r25, r4, r3 o5>A3
  A3: mul r25, r4, r3 d5>A1 }
{ A2: mul r26, r8, r9 o6>A0 uns1
  A0: mul r26, r8, r9 d6>A2 uns1
  A3: mul r27, r6, r6 o7>A1 uns1
  A1: mul r27, r6, r6 d7>A3 uns1 }
{ A0: mul r28, r10, r14 o8>A3 uns1
  A3: mul r28, r10, r14 d8>A0 uns1
  A2: mul r29, r16, r7 o9>A1 uns1
  A1: mul r29, r16, r7 d9>A2 uns1 }
{ A1: mul r30, r15, r15 o10>A0 uns1
  A0: mul r30, r15, r15 d10>A1 uns1
  A3: mul r31, r4, r3 o11>A2 uns1
  A2: mul r31, r4, r3 d11>A3 uns1 }
{ A0: mul r32, r8, r9 o12>A1 uns2
  A1: mul r32, r8, r9 d12>A0 uns2
  A2: mul r33, r6, r6 o13>A3 uns2
  A3: mul r33, r6, r6 d13>A2 uns2 }
{ A1: mul r34, r10, r14 o14>A2 uns2
  A2: mul r34, r10, r14 d14>A1 uns2
  A3: mul r35, r16, r7 o15>A0 uns2
  A0: mul r35, r16, r7 d15>A3 uns2 }
{ A0: mul r36, r15, r15 o0>A2 uns2
  A2: mul r36, r15, r15 d0>A0 uns2
  A1: mul r37, r4, r3 o1>A3 uns2
  A3: mul r37, r4, r3 d1>A1 uns2 }
{ A2: mul r38, r8, r9 o2>A0 uns1 uns2
  A0: mul r38, r8, r9 d2>A2 uns1 uns2
  A3: mul r39, r6, r6 o3>A1 uns1 uns2
  A1: mul r39, r6, r6 d3>A3 uns1 uns2 }
{ A0: mul r40, r10, r14 o4>A3 uns1 uns2
  A3: mul r40, r10, r14 d4>A0 uns1 uns2
  A2: mul r41, r16, r7 o5>A1 uns1 uns2
  A1: mul r41, r16, r7 d5>A2 uns1 uns2 }
{ A1: mul r42, r15, r15 o6>A0 uns1 uns2
  A0: mul r42, r15, r15 d6>A1 uns1 uns2
  A3: mul r43, r4, r3 o7>A2 uns1 uns2
  A2: mul r43, r4, r3 d7>A3 uns1 uns2 }
{ A0: mul2q r44, r8, r9 o8>A1
  A1: mul2q r44, r8, r9 d8>A0
  A2: mul2q r45, r6, r6 o9>A3
  A3: mul2q r45, r6, r6 d9>A2 }
{ A1: mul2q r46, r10, r14 o10>A2
  A2: mul2q r46, r10, r14 d10>A1
  A3: mul2q r47, r16, r7 o11>A0
  A0: mul2q r47, r16, r7 d11>A3 }
{ A0: mul2q r48, r15, r15 o12>A2
  A2: mul2q r48, r15, r15 d12>A0
  A1: mul2q r49, r4, r3 o13>A3
  A3: mul2q r49, r4, r3 d13>A1 }
{ A2: mul2q r50, r8, r9 o14>A0 uns1
  A0: mul2q r50, r8, r9 d14>A2 uns1
  A3: mul2q r51, r6, r6 o15>A1 uns1
  A1: mul2q r51, r6, r6 d15>A3 uns1 }
{ A0: mul2q r52, r10, r14 o0>A3 uns1
  A3: mul2q r52, r10, r14 d0>A0 uns1
  A2: mul2q r53, r16, r7 o1>A1 uns1
  A1: mul2q r53, r16, r7 d1>A2 uns1 }
{ A1: mul2q r54, r15, r15 o2>A0 uns1
  A0: mul2q r54, r15, r15 d2>A1 uns1
  A3: mul2q r55, r4, r3 o3>A2 uns1
  A2: mul2q r55, r4, r3 d3>A3 uns1 }
{ A0: mul2q r56, r8, r9 o4>A1 uns2
  A1: mul2q r56, r8, r9 d4>A0 uns2
  A2: mul2q r57, r6, r6 o5>A3 uns2
  A3: mul2q r57, r6, r6 d5>A2 uns2 }
{ A1: mul2q r58, r10, r14 o6>A2 uns2
  A2: mul2q r58, r10, r14 d6>A1 uns2
  A3: mul2q r59, r16, r7 o7>A0 uns2
  A0: mul2q r59, r16, r7 d7>A3 uns2 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: mul2q r20, r15, r15 o8>A2 uns2
  A2: mul2q r20, r15, r15 d8>A0 uns2
  A1: mul2q r21, r4, r3 o9>A3 uns2
  A3: mul2q r21, r4, r3 d9>A1 uns2 }
{ A2: mul2q r22, r8, r9 o10>A0 uns1 uns2
  A0: mul2q r22, r8, r9 d10>A2 uns1 uns2
  A3: mul2q r23, r6, r6 o11>A1 uns1 uns2
  A1: mul2q r23, r6, r6 d11>A3 uns1 uns2 }
{ A0: mul2q r24, r10, r14 o12>A3 uns1 uns2
  A3: mul2q r24, r10, r14 d12>A0 uns1 uns2
  A2: mul2q r25, r16, r7 o13>A1 uns1 uns2
  A1: mul2q r25, r16, r7 d13>A2 uns1 uns2 }
{ A1: mul2q r26, r15, r15 o14>A0 uns1 uns2
  A0: mul2q r26, r15, r15 d14>A1 uns1 uns2
  A3: mul2q r27, r4, r3 o15>A2 uns1 uns2
  A2: mul2q r27, r4, r3 d15>A3 uns1 uns2 }
{ A0: cmulq r28, r8, r9 o0>A1
  A1: cmulq r28, r8, r9 d0>A0
  A2: cmulq r29, r6, r6 o1>A3
  A3: cmulq r29, r6, r6 d1>A2 }
{ A1: cmulq r30, r10, r14 o2>A2
  A2: cmulq r30, r10, r14 d2>A1
  A3: cmulq r31, r16, r7 o3>A0
  A0: cmulq r31, r16, r7 d3>A3 }
{ A0: cmulq r32, r15, r15 o4>A2
  A2: cmulq r32, r15, r15 d4>A0
  A1: cmulq r33, r4, r3 o5>A3
  A3: cmulq r33, r4, r3 d5>A1 }
{ A2: cmulq r34, r8, r9 o6>A0 uns1
  A0: cmulq r34, r8, r9 d6>A2 uns1
  A3: cmulq r35, r6, r6 o7>A1 uns1
  A1: cmulq r35, r6, r6 d7>A3 uns1 }
{ A0: cmulq r36, r10, r14 o8>A3 uns1
  A3: cmulq r36, r10, r14 d8>A0 uns1
  A2: cmulq r37, r16, r7 o9>A1 uns1
  A1: cmulq r37, r16, r7 d9>A2 uns1 }
{ A1: cmulq r38, r15, r15 o10>A0 uns1
  A0: cmulq r38, r15, r15 d10>A1 uns1
  A3: cmulq r39, r4, r3 o11>A2 uns1
  A2: cmulq r39, r4, r3 d11>A3 uns1 }
{ A0: cmulq r40, r8, r9 o12>A1 uns2
  A1: cmulq r40, r8, r9 d12>A0 uns2
  A2: cmulq r41, r6, r6 o13>A3 uns2
  A3: cmulq r41, r6, r6 d13>A2 uns2 }
{ A1: cmulq r42, r10, r14 o14>A2 uns2
  A2: cmulq r42, r10, r14 d14>A1 uns2
  A3: cmulq r43, r16, r7 o15>A0 uns2
  A0: cmulq r43, r16, r7 d15>A3 uns2 }
{ A0: cmulq r44, r15, r15 o0>A2 uns2
  A2: cmulq r44, r15, r15 d0>A0 uns2
  A1: cmulq r45, r4, r3 o1>A3 uns2
  A3: cmulq r45, r4, r3 d1>A1 uns2 }
{ A2: cmulq r46, r8, r9 o2>A0 uns1 uns2
  A0: cmulq r46, r8, r9 d2>A2 uns1 uns2
  A3: cmulq r47, r6, r6 o3>A1 uns1 uns2
  A1: cmulq r47, r6, r6 d3>A3 uns1 uns2 }
{ A0: cmulq r48, r10, r14 o4>A3 uns1 uns2
  A3: cmulq r48, r10, r14 d4>A0 uns1 uns2
  A2: cmulq r49, r16, r7 o5>A1 uns1 uns2
  A1: cmulq r49, r16, r7 d5>A2 uns1 uns2 }
{ A1: cmulq r50, r15, r15 o6>A0 uns1 uns2
  A0: cmulq r50, r15, r15 d6>A1 uns1 uns2
  A3: cmulq r51, r4, r3 o7>A2 uns1 uns2
  A2: cmulq r51, r4, r3 d7>A3 uns1 uns2 }
{ A0: mul32 r52, r8, r9 o8>A1
  A1: mul32 r52, r8, r9 d8>A0
  A2: mul32 r53, r6, r6 o9>A3
  A3: mul32 r53, r6, r6 d9>A2 }
{ A1: mul32 r54, r10, r14 o10>A2
  A2: mul32 r54, r10, r14 d10>A1
  A3: mul32 r55, r16, r7 o11>A0
  A0: mul32 r55, r16, r7 d11>A3 }
{ A0: mul32 r56, r15, r15 o12>A2
  A2: mul32 r56, r15, r15 d12>A0
  A1: mul32 r57, r4, r3 o13>A3
  A3: mul32 r57, r4, r3 d13>A1 }
{ A2: mul32 r58, r5, r5 o14>A0
  A0: mul32 r58, r5, r5 d14>A2
  A3: mul32 r59, r5, r6 o15>A1
  A1: mul32 r59, r5, r6 d15>A3 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: mul32 r20, r8, r9 o0>A3 uns1
  A3: mul32 r20, r8, r9 d0>A0 uns1
  A2: mul32 r21, r6, r6 o1>A1 uns1
  A1: mul32 r21, r6, r6 d1>A2 uns1 }
{ A1: mul32 r22, r10, r14 o2>A0 uns1
  A0: mul32 r22, r10, r14 d2>A1 uns1
  A3: mul32 r23, r16, r7 o3>A2 uns1
  A2: mul32 r23, r16, r7 d3>A3 uns1 }
{ A0: mul32 r24, r15, r15 o4>A1 uns1
  A1: mul32 r24, r15, r15 d4>A0 uns1
  A2: mul32 r25, r4, r3 o5>A3 uns1
  A3: mul32 r25, r4, r3 d5>A2 uns1 }
{ A1: mul32 r26, r5, r5 o6>A2 uns1
  A2: mul32 r26, r5, r5 d6>A1 uns1
  A3: mul32 r27, r5, r6 o7>A0 uns1
  A0: mul32 r27, r5, r6 d7>A3 uns1 }
{ A0: mul32 r28, r8, r9 o8>A2 uns2
  A2: mul32 r28, r8, r9 d8>A0 uns2
  A1: mul32 r29, r6, r6 o9>A3 uns2
  A3: mul32 r29, r6, r6 d9>A1 uns2 }
{ A2: mul32 r30, r10, r14 o10>A0 uns2
  A0: mul32 r30, r10, r14 d10>A2 uns2
  A3: mul32 r31, r16, r7 o11>A1 uns2
  A1: mul32 r31, r16, r7 d11>A3 uns2 }
{ A0: mul32 r32, r15, r15 o12>A3 uns2
  A3: mul32 r32, r15, r15 d12>A0 uns2
  A2: mul32 r33, r4, r3 o13>A1 uns2
  A1: mul32 r33, r4, r3 d13>A2 uns2 }
{ A1: mul32 r34, r5, r5 o14>A0 uns2
  A0: mul32 r34, r5, r5 d14>A1 uns2
  A3: mul32 r35, r5, r6 o15>A2 uns2
  A2: mul32 r35, r5, r6 d15>A3 uns2 }
{ A0: mul32 r36, r8, r9 o0>A1 uns1 uns2
  A1: mul32 r36, r8, r9 d0>A0 uns1 uns2
  A2: mul32 r37, r6, r6 o1>A3 uns1 uns2
  A3: mul32 r37, r6, r6 d1>A2 uns1 uns2 }
{ A1: mul32 r38, r10, r14 o2>A2 uns1 uns2
  A2: mul32 r38, r10, r14 d2>A1 uns1 uns2
  A3: mul32 r39, r16, r7 o3>A0 uns1 uns2
  A0: mul32 r39, r16, r7 d3>A3 uns1 uns2 }
{ A0: mul32 r40, r15, r15 o4>A2 uns1 uns2
  A2: mul32 r40, r15, r15 d4>A0 uns1 uns2
  A1: mul32 r41, r4, r3 o5>A3 uns1 uns2
  A3: mul32 r41, r4, r3 d5>A1 uns1 uns2 }
{ A2: mul32 r42, r5, r5 o6>A0 uns1 uns2
  A0: mul32 r42, r5, r5 d6>A2 uns1 uns2
  A3: mul32 r43, r5, r6 o7>A1 uns1 uns2
  A1: mul32 r43, r5, r6 d7>A3 uns1 uns2 }
{ A0: mul32 r44, r8, r9 o8>A3 q31
  A3: mul32 r44, r8, r9 d8>A0 q31
  A2: mul32 r45, r6, r6 o9>A1 q31
  A1: mul32 r45, r6, r6 d9>A2 q31 }
{ A1: mul32 r46, r10, r14 o10>A0 q31
  A0: mul32 r46, r10, r14 d10>A1 q31
  A3: mul32 r47, r16, r7 o11>A2 q31
  A2: mul32 r47, r16, r7 d11>A3 q31 }
{ A0: mul32 r48, r15, r15 o12>A1 q31
  A1: mul32 r48, r15, r15 d12>A0 q31
  A2: mul32 r49, r4, r3 o13>A3 q31
  A3: mul32 r49, r4, r3 d13>A2 q31 }
{ A1: mul32 r50, r5, r5 o14>A2 q31
  A2: mul32 r50, r5, r5 d14>A1 q31
  A3: mul32 r51, r5, r6 o15>A0 q31
  A0: mul32 r51, r5, r6 d15>A3 q31 }
{ A0: mul32 r52, r8, r9 o0>A2 q31 uns1
  A2: mul32 r52, r8, r9 d0>A0 q31 uns1
  A1: mul32 r53, r6, r6 o1>A3 q31 uns1
  A3: mul32 r53, r6, r6 d1>A1 q31 uns1 }
{ A2: mul32 r54, r10, r14 o2>A0 q31 uns1
  A0: mul32 r54, r10, r14 d2>A2 q31 uns1
  A3: mul32 r55, r16, r7 o3>A1 q31 uns1
  A1: mul32 r55, r16, r7 d3>A3 q31 uns1 }
{ A0: mul32 r56, r15, r15 o4>A3 q31 uns1
  A3: mul32 r56, r15, r15 d4>A0 q31 uns1
  A2: mul32 r57, r4, r3 o5>A1 q31 uns1
  A1: mul32 r57, r4, r3 d5>A2 q31 uns1 }
{ A1: mul32 r58, r5, r5 o6>A0 q31 uns1
  A0: mul32 r58, r5, r5 d6>A1 q31 uns1
  A3: mul32 r59, r5, r6 o7>A2 q31 uns1
  A2: mul32 r59, r5, r6 d7>A3 q31 uns1 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: mul32 r20, r8, r9 o8>A1 q31 uns2
  A1: mul32 r20, r8, r9 d8>A0 q31 uns2
  A2: mul32 r21, r6, r6 o9>A3 q31 uns2
  A3: mul32 r21, r6, r6 d9>A2 q31 uns2 }
{ A1: mul32 r22, r10, r14 o10>A2 q31 uns2
  A2: mul32 r22, r10, r14 d10>A1 q31 uns2
  A3: mul32 r23, r16, r7 o11>A0 q31 uns2
  A0: mul32 r23, r16, r7 d11>A3 q31 uns2 }
{ A0: mul32 r24, r15, r15 o12>A2 q31 uns2
  A2: mul32 r24, r15, r15 d12>A0 q31 uns2
  A1: mul32 r25, r4, r3 o13>A3 q31 uns2
  A3: mul32 r25, r4, r3 d13>A1 q31 uns2 }
{ A2: mul32 r26, r5, r5 o14>A0 q31 uns2
  A0: mul32 r26, r5, r5 d14>A2 q31 uns2
  A3: mul32 r27, r5, r6 o15>A1 q31 uns2
  A1: mul32 r27, r5, r6 d15>A3 q31 uns2 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8

; ACCUMULATION
{ A0: accw a0, r7 o0>A3 zero
  A3: accw a0, r7 d0>A0 zero
  A2: accw a1, r6 o1>A1 zero
  A1: accw a1, r6 d1>A2 zero }
{ A1: accw a2, r5 o2>A0 zero
  A0: accw a2, r5 d2>A1 zero
  A3: accw a3, r4 o3>A2 zero uns1
  A2: accw a3, r4 d3>A3 zero uns1 }
{ A0: mac a0, r8, r9 o4>A1
  A1: mac a0, r8, r9 d4>A0
  A2: mac a1, r6, r6 o5>A3
  A3: mac a1, r6, r6 d5>A2 }
{ A1: mac a2, r10, r14 o6>A2
  A2: mac a2, r10, r14 d6>A1
  A3: mac a3, r16, r7 o7>A0
  A0: mac a3, r16, r7 d7>A3 }
{ A0: mac a0, r8, r9 o8>A2
  A2: mac a0, r8, r9 d8>A0
  A1: mac a1, r6, r6 o9>A3
  A3: mac a1, r6, r6 d9>A1 }
{ A2: mac a2, r10, r14 o10>A0
  A0: mac a2, r10, r14 d10>A2
  A3: mac a3, r16, r7 o11>A1
  A1: mac a3, r16, r7 d11>A3 }
{ A0: accr r20, a0 o12>A3
  A3: accr r20, a0 d12>A0
  A2: accrh r21, a0 o13>A1
  A1: accrh r21, a0 d13>A2 }
{ A1: accr r22, a1 o14>A0
  A0: accr r22, a1 d14>A1
  A3: accrh r23, a1 o15>A2
  A2: accrh r23, a1 d15>A3 }
{ A0: accr r24, a2 o0>A1
  A1: accr r24, a2 d0>A0
  A2: accrh r25, a2 o1>A3
  A3: accrh r25, a2 d1>A2 }
{ A1: accr r26, a3 o2>A2
  A2: accr r26, a3 d2>A1
  A3: accrh r27, a3 o3>A0
  A0: accrh r27, a3 d3>A3 }
{ A0: accw a0, r7 o4>A2 zero
  A2: accw a0, r7 d4>A0 zero
  A1: accw a1, r6 o5>A3 zero
  A3: accw a1, r6 d5>A1 zero }
{ A2: accw a2, r5 o6>A0 zero
  A0: accw a2, r5 d6>A2 zero
  A3: accw a3, r4 o7>A1 zero uns1
  A1: accw a3, r4 d7>A3 zero uns1 }
{ A0: mac a0, r8, r9 o8>A3 neg
  A3: mac a0, r8, r9 d8>A0 neg
  A2: mac a1, r6, r6 o9>A1 neg
  A1: mac a1, r6, r6 d9>A2 neg }
{ A1: mac a2, r10, r14 o10>A0 neg
  A0: mac a2, r10, r14 d10>A1 neg
  A3: mac a3, r16, r7 o11>A2 neg
  A2: mac a3, r16, r7 d11>A3 neg }
{ A0: mac a0, r8, r9 o12>A1 neg
  A1: mac a0, r8, r9 d12>A0 neg
  A2: mac a1, r6, r6 o13>A3 neg
  A3: mac a1, r6, r6 d13>A2 neg }
{ A1: mac a2, r10, r14 o14>A2 neg
  A2: mac a2, r10, r14 d14>A1 neg
  A3: mac a3, r16, r7 o15>A0 neg
  A0: mac a3, r16, r7 d15>A3 neg }
{ A0: accr r28, a0 o0>A2
  A2: accr r28, a0 d0>A0
  A1: accrh r29, a0 o1>A3
  A3: accrh r29, a0 d1>A1 }
{ A2: accr r30, a1 o2>A0
  A0: accr r30, a1 d2>A2
  A3: accrh r31, a1 o3>A1
  A1: accrh r31, a1 d3>A3 }
{ A0: accr r32, a2 o4>A3
  A3: accr r32, a2 d4>A0
  A2: accrh r33, a2 o5>A1
  A1: accrh r33, a2 d5>A2 }
{ A1: accr r34, a3 o6>A0
  A0: accr r34, a3 d6>A1
  A3: accrh r35, a3 o7>A2
  A2: accrh r35, a3 d7>A3 }
{ A0: accw a0, r7 o8>A1 zero
  A1: accw a0, r7 d8>A0 zero
  A2: accw a1, r6 o9>A3 zero
  A3: accw a1, r6 d9>A2 zero }
{ A1: accw a2, r5 o10>A2 zero
  A2: accw a2, r5 d10>A1 zero
  A3: accw a3, r4 o11>A0 zero uns1
  A0: accw a3, r4 d11>A3 zero uns1 }
{ A0: mac a0, r8, r9 o12>A2 zero
  A2: mac a0, r8, r9 d12>A0 zero
  A1: mac a1, r6, r6 o13>A3 zero
  A3: mac a1, r6, r6 d13>A1 zero }
{ A2: mac a2, r10, r14 o14>A0 zero
  A0: mac a2, r10, r14 d14>A2 zero
  A3: mac a3, r16, r7 o15>A1 zero
  A1: mac a3, r16, r7 d15>A3 zero }
{ A0: mac a0, r8, r9 o0>A3 zero
  A3: mac a0, r8, r9 d0>A0 zero
  A2: mac a1, r6, r6 o1>A1 zero
  A1: mac a1, r6, r6 d1>A2 zero }
{ A1: mac a2, r10, r14 o2>A0 zero
  A0: mac a2, r10, r14 d2>A1 zero
  A3: mac a3, r16, r7 o3>A2 zero
  A2: mac a3, r16, r7 d3>A3 zero }
{ A0: accr r36, a0 o4>A1
  A1: accr r36, a0 d4>A0
  A2: accrh r37, a0 o5>A3
  A3: accrh r37, a0 d5>A2 }
{ A1: accr r38, a1 o6>A2
  A2: accr r38, a1 d6>A1
  A3: accrh r39, a1 o7>A0
  A0: accrh r39, a1 d7>A3 }
{ A0: accr r40, a2 o8>A2
  A2: accr r40, a2 d8>A0
  A1: accrh r41, a2 o9>A3
  A3: accrh r41, a2 d9>A1 }
{ A2: accr r42, a3 o10>A0
  A0: accr r42, a3 d10>A2
  A3: accrh r43, a3 o11>A1
  A1: accrh r43, a3 d11>A3 }
{ A0: accw a0, r7 o12>A3 zero
  A3: accw a0, r7 d12>A0 zero
  A2: accw a1, r6 o13>A1 zero
  A1: accw a1, r6 d13>A2 zero }
{ A1: accw a2, r5 o14>A0 zero
  A0: accw a2, r5 d14>A1 zero
  A3: accw a3, r4 o15>A2 zero uns1
  A2: accw a3, r4 d15>A3 zero uns1 }
{ A0: mac a0, r8, r9 o0>A1 neg zero
  A1: mac a0, r8, r9 d0>A0 neg zero
  A2: mac a1, r6, r6 o1>A3 neg zero
  A3: mac a1, r6, r6 d1>A2 neg zero }
{ A1: mac a2, r10, r14 o2>A2 neg zero
  A2: mac a2, r10, r14 d2>A1 neg zero
  A3: mac a3, r16, r7 o3>A0 neg zero
  A0: mac a3, r16, r7 d3>A3 neg zero }
{ A0: mac a0, r8, r9 o4>A2 neg zero
  A2: mac a0, r8, r9 d4>A0 neg zero
  A1: mac a1, r6, r6 o5>A3 neg zero
  A3: mac a1, r6, r6 d5>A1 neg zero }
{ A2: mac a2, r10, r14 o6>A0 neg zero
  A0: mac a2, r10, r14 d6>A2 neg zero
  A3: mac a3, r16, r7 o7>A1 neg zero
  A1: mac a3, r16, r7 d7>A3 neg zero }
{ A0: accr r44, a0 o8>A3
  A3: accr r44, a0 d8>A0
  A2: accrh r45, a0 o9>A1
  A1: accrh r45, a0 d9>A2 }
{ A1: accr r46, a1 o10>A0
  A0: accr r46, a1 d10>A1
  A3: accrh r47, a1 o11>A2
  A2: accrh r47, a1 d11>A3 }
{ A0: accr r48, a2 o12>A1
  A1: accr r48, a2 d12>A0
  A2: accrh r49, a2 o13>A3
  A3: accrh r49, a2 d13>A2 }
{ A1: accr r50, a3 o14>A2
  A2: accr r50, a3 d14>A1
  A3: accrh r51, a3 o15>A0
  A0: accrh r51, a3 d15>A3 }
{ A0: accw a0, r7 o0>A2 zero
  A2: accw a0, r7 d0>A0 zero
  A1: accw a1, r6 o1>A3 zero
  A3: accw a1, r6 d1>A1 zero }
{ A2: accw a2, r5 o2>A0 zero
  A0: accw a2, r5 d2>A2 zero
  A3: accw a3, r4 o3>A1 zero uns1
  A1: accw a3, r4 d3>A3 zero uns1 }
{ A0: mac a0, r8, r9 o4>A3 uns1 uns2
  A3: mac a0, r8, r9 d4>A0 uns1 uns2
  A2: mac a1, r6, r6 o5>A1 uns1 uns2
  A1: mac a1, r6, r6 d5>A2 uns1 uns2 }
{ A1: mac a2, r10, r14 o6>A0 uns1 uns2
  A0: mac a2, r10, r14 d6>A1 uns1 uns2
  A3: mac a3, r16, r7 o7>A2 uns1 uns2
  A2: mac a3, r16, r7 d7>A3 uns1 uns2 }
{ A0: mac a0, r8, r9 o8>A1 uns1 uns2
  A1: mac a0, r8, r9 d8>A0 uns1 uns2
  A2: mac a1, r6, r6 o9>A3 uns1 uns2
  A3: mac a1, r6, r6 d9>A2 uns1 uns2 }
{ A1: mac a2, r10, r14 o10>A2 uns1 uns2
  A2: mac a2, r10, r14 d10>A1 uns1 uns2
  A3: mac a3, r16, r7 o11>A0 uns1 uns2
  A0: mac a3, r16, r7 d11>A3 uns1 uns2 }
{ A0: accr r52, a0 o12>A2
  A2: accr r52, a0 d12>A0
  A1: accrh r53, a0 o13>A3
  A3: accrh r53, a0 d13>A1 }
{ A2: accr r54, a1 o14>A0
  A0: accr r54, a1 d14>A2
  A3: accrh r55, a1 o15>A1
  A1: accrh r55, a1 d15>A3 }
{ A0: accr r56, a2 o0>A3
  A3: accr r56, a2 d0>A0
  A2: accrh r57, a2 o1>A1
  A1: accrh r57, a2 d1>A2 }
{ A1: accr r58, a3 o2>A0
  A0: accr r58, a3 d2>A1
  A3: accrh r59, a3 o3>A2
  A2: accrh r59, a3 d3>A3 }
{ A0: accw a0, r7 o4>A1 zero
  A1: accw a0, r7 d4>A0 zero
  A2: accw a1, r6 o5>A3 zero
  A3: accw a1, r6 d5>A2 zero }
{ A1: accw a2, r5 o6>A2 zero
  A2: accw a2, r5 d6>A1 zero
  A3: accw a3, r4 o7>A0 zero uns1
  A0: accw a3, r4 d7>A3 zero uns1 }
{ A0: mac2s a0, r8, r9 o8>A2
  A2: mac2s a0, r8, r9 d8>A0
  A1: mac2s a1, r6, r6 o9>A3
  A3: mac2s a1, r6, r6 d9>A1 }
{ A2: mac2s a2, r10, r14 o10>A0
  A0: mac2s a2, r10, r14 d10>A2
  A3: mac2s a3, r16, r7 o11>A1
  A1: mac2s a3, r16, r7 d11>A3 }
{ A0: mac2s a0, r8, r9 o12>A3
  A3: mac2s a0, r8, r9 d12>A0
  A2: mac2s a1, r6, r6 o13>A1
  A1: mac2s a1, r6, r6 d13>A2 }
{ A1: mac2s a2, r10, r14 o14>A0
  A0: mac2s a2, r10, r14 d14>A1
  A3: mac2s a3, r16, r7 o15>A2
  A2: mac2s a3, r16, r7 d15>A3 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: accr r20, a0 o0>A1
  A1: accr r20, a0 d0>A0
  A2: accrh r21, a0 o1>A3
  A3: accrh r21, a0 d1>A2 }
{ A1: accr r22, a1 o2>A2
  A2: accr r22, a1 d2>A1
  A3: accrh r23, a1 o3>A0
  A0: accrh r23, a1 d3>A3 }
{ A0: accr r24, a2 o4>A2
  A2: accr r24, a2 d4>A0
  A1: accrh r25, a2 o5>A3
  A3: accrh r25, a2 d5>A1 }
{ A2: accr r26, a3 o6>A0
  A0: accr r26, a3 d6>A2
  A3: accrh r27, a3 o7>A1
  A1: accrh r27, a3 d7>A3 }
{ A0: accw a0, r7 o8>A3 zero
  A3: accw a0, r7 d8>A0 zero
  A2: accw a1, r6 o9>A1 zero
  A1: accw a1, r6 d9>A2 zero }
{ A1: accw a2, r5 o10>A0 zero
  A0: accw a2, r5 d10>A1 zero
  A3: accw a3, r4 o11>A2 zero uns1
  A2: accw a3, r4 d11>A3 zero uns1 }
{ A0: mac2s a0, r8, r9 o12>A1 neg
  A1: mac2s a0, r8, r9 d12>A0 neg
  A2: mac2s a1, r6, r6 o13>A3 neg
  A3: mac2s a1, r6, r6 d13>A2 neg }
{ A1: mac2s a2, r10, r14 o14>A2 neg
  A2: mac2s a2, r10, r14 d14>A1 neg
  A3: mac2s a3, r16, r7 o15>A0 neg
  A0: mac2s a3, r16, r7 d15>A3 neg }
{ A0: mac2s a0, r8, r9 o0>A2 neg
  A2: mac2s a0, r8, r9 d0>A0 neg
  A1: mac2s a1, r6, r6 o1>A3 neg
  A3: mac2s a1, r6, r6 d1>A1 neg }
{ A2: mac2s a2, r10, r14 o2>A0 neg
  A0: mac2s a2, r10, r14 d2>A2 neg
  A3: mac2s a3, r16, r7 o3>A1 neg
  A1: mac2s a3, r16, r7 d3>A3 neg }
{ A0: accr r28, a0 o4>A3
  A3: accr r28, a0 d4>A0
  A2: accrh r29, a0 o5>A1
  A1: accrh r29, a0 d5>A2 }
{ A1: accr r30, a1 o6>A0
  A0: accr r30, a1 d6>A1
  A3: accrh r31, a1 o7>A2
  A2: accrh r31, a1 d7>A3 }
{ A0: accr r32, a2 o8>A1
  A1: accr r32, a2 d8>A0
  A2: accrh r33, a2 o9>A3
  A3: accrh r33, a2 d9>A2 }
{ A1: accr r34, a3 o10>A2
  A2: accr r34, a3 d10>A1
  A3: accrh r35, a3 o11>A0
  A0: accrh r35, a3 d11>A3 }
{ A0: accw a0, r7 o12>A2 zero
  A2: accw a0, r7 d12>A0 zero
  A1: accw a1, r6 o13>A3 zero
  A3: accw a1, r6 d13>A1 zero }
{ A2: accw a2, r5 o14>A0 zero
  A0: accw a2, r5 d14>A2 zero
  A3: accw a3, r4 o15>A1 zero uns1
  A1: accw a3, r4 d15>A3 zero uns1 }
{ A0: mac2s a0, r8, r9 o0>A3 zero
  A3: mac2s a0, r8, r9 d0>A0 zero
  A2: mac2s a1, r6, r6 o1>A1 zero
  A1: mac2s a1, r6, r6 d1>A2 zero }
{ A1: mac2s a2, r10, r14 o2>A0 zero
  A0: mac2s a2, r10, r14 d2>A1 zero
  A3: mac2s a3, r16, r7 o3>A2 zero
  A2: mac2s a3, r16, r7 d3>A3 zero }
{ A0: mac2s a0, r8, r9 o4>A1 zero
  A1: mac2s a0, r8, r9 d4>A0 zero
  A2: mac2s a1, r6, r6 o5>A3 zero
  A3: mac2s a1, r6, r6 d5>A2 zero }
{ A1: mac2s a2, r10, r14 o6>A2 zero
  A2: mac2s a2, r10, r14 d6>A1 zero
  A3: mac2s a3, r16, r7 o7>A0 zero
  A0: mac2s a3, r16, r7 d7>A3 zero }
{ A0: accr r36, a0 o8>A2
  A2: accr r36, a0 d8>A0
  A1: accrh r37, a0 o9>A3
  A3: accrh r37, a0 d9>A1 }
{ A2: accr r38, a1 o10>A0
  A0: accr r38, a1 d10>A2
  A3: accrh r39, a1 o11>A1
  A1: accrh r39, a1 d11>A3 }
{ A0: accr r40, a2 o12>A3
  A3: accr r40, a2 d12>A0
  A2: accrh r41, a2 o13>A1
  A1: accrh r41, a2 d13>A2 }
{ A1: accr r42, a3 o14>A0
  A0: accr r42, a3 d14>A1
  A3: accrh r43, a3 o15>A2
  A2: accrh r43, a3 d15>A3 }
{ A0: accw a0, r7 o0>A1 zero
  A1: accw a0, r7 d0>A0 zero
  A2: accw a1, r6 o1>A3 zero
  A3: accw a1, r6 d1>A2 zero }
{ A1: accw a2, r5 o2>A2 zero
  A2: accw a2, r5 d2>A1 zero
  A3: accw a3, r4 o3>A0 zero uns1
  A0: accw a3, r4 d3>A3 zero uns1 }
{ A0: mac2s a0, r8, r9 o4>A2 neg zero
  A2: mac2s a0, r8, r9 d4>A0 neg zero
  A1: mac2s a1, r6, r6 o5>A3 neg zero
  A3: mac2s a1, r6, r6 d5>A1 neg zero }
{ A2: mac2s a2, r10, r14 o6>A0 neg zero
  A0: mac2s a2, r10, r14 d6>A2 neg zero
  A3: mac2s a3, r16, r7 o7>A1 neg zero
  A1: mac2s a3, r16, r7 d7>A3 neg zero }
{ A0: mac2s a0, r8, r9 o8>A3 neg zero
  A3: mac2s a0, r8, r9 d8>A0 neg zero
  A2: mac2s a1, r6, r6 o9>A1 neg zero
  A1: mac2s a1, r6, r6 d9>A2 neg zero }
{ A1: mac2s a2, r10, r14 o10>A0 neg zero
  A0: mac2s a2, r10, r14 d10>A1 neg zero
  A3: mac2s a3, r16, r7 o11>A2 neg zero
  A2: mac2s a3, r16, r7 d11>A3 neg zero }
{ A0: accr r44, a0 o12>A1
  A1: accr r44, a0 d12>A0
  A2: accrh r45, a0 o13>A3
  A3: accrh r45, a0 d13>A2 }
{ A1: accr r46, a1 o14>A2
  A2: accr r46, a1 d14>A1
  A3: accrh r47, a1 o15>A0
  A0: accrh r47, a1 d15>A3 }
{ A0: accr r48, a2 o0>A2
  A2: accr r48, a2 d0>A0
  A1: accrh r49, a2 o1>A3
  A3: accrh r49, a2 d1>A1 }
{ A2: accr r50, a3 o2>A0
  A0: accr r50, a3 d2>A2
  A3: accrh r51, a3 o3>A1
  A1: accrh r51, a3 d3>A3 }
{ A0: accw a0, r7 o4>A3 zero
  A3: accw a0, r7 d4>A0 zero
  A2: accw a1, r6 o5>A1 zero
  A1: accw a1, r6 d5>A2 zero }
{ A1: accw a2, r5 o6>A0 zero
  A0: accw a2, r5 d6>A1 zero
  A3: accw a3, r4 o7>A2 zero uns1
  A2: accw a3, r4 d7>A3 zero uns1 }
{ A0: mac2s a0, r8, r9 o8>A1 uns1 uns2
  A1: mac2s a0, r8, r9 d8>A0 uns1 uns2
  A2: mac2s a1, r6, r6 o9>A3 uns1 uns2
  A3: mac2s a1, r6, r6 d9>A2 uns1 uns2 }
{ A1: mac2s a2, r10, r14 o10>A2 uns1 uns2
  A2: mac2s a2, r10, r14 d10>A1 uns1 uns2
  A3: mac2s a3, r16, r7 o11>A0 uns1 uns2
  A0: mac2s a3, r16, r7 d11>A3 uns1 uns2 }
{ A0: mac2s a0, r8, r9 o12>A2 uns1 uns2
  A2: mac2s a0, r8, r9 d12>A0 uns1 uns2
  A1: mac2s a1, r6, r6 o13>A3 uns1 uns2
  A3: mac2s a1, r6, r6 d13>A1 uns1 uns2 }
{ A2: mac2s a2, r10, r14 o14>A0 uns1 uns2
  A0: mac2s a2, r10, r14 d14>A2 uns1 uns2
  A3: mac2s a3, r16, r7 o15>A1 uns1 uns2
  A1: mac2s a3, r16, r7 d15>A3 uns1 uns2 }
{ A0: accr r52, a0 o0>A3
  A3: accr r52, a0 d0>A0
  A2: accrh r53, a0 o1>A1
  A1: accrh r53, a0 d1>A2 }
{ A1: accr r54, a1 o2>A0
  A0: accr r54, a1 d2>A1
  A3: accrh r55, a1 o3>A2
  A2: accrh r55, a1 d3>A3 }
{ A0: accr r56, a2 o4>A1
  A1: accr r56, a2 d4>A0
  A2: accrh r57, a2 o5>A3
  A3: accrh r57, a2 d5>A2 }
{ A1: accr r58, a3 o6>A2
  A2: accr r58, a3 d6>A1
  A3: accrh r59, a3 o7>A0
  A0: accrh r59, a3 d7>A3 }
{ A0: accw a0, r7 o8>A2 zero
  A2: accw a0, r7 d8>A0 zero
  A1: accw a1, r6 o9>A3 zero
  A3: accw a1, r6 d9>A1 zero }
{ A2: accw a2, r5 o10>A0 zero
  A0: accw a2, r5 d10>A2 zero
  A3: accw a3, r4 o11>A1 zero uns1
  A1: accw a3, r4 d11>A3 zero uns1 }
{ A0: cmacr a0, r8, r9 o12>A3
  A3: cmacr a0, r8, r9 d12>A0
  A2: cmacr a1, r6, r6 o13>A1
  A1: cmacr a1, r6, r6 d13>A2 }
{ A1: cmacr a2, r10, r14 o14>A0
  A0: cmacr a2, r10, r14 d14>A1
  A3: cmacr a3, r16, r7 o15>A2
  A2: cmacr a3, r16, r7 d15>A3 }
{ A0: cmacr a0, r8, r9 o0>A1
  A1: cmacr a0, r8, r9 d0>A0
  A2: cmacr a1, r6, r6 o1>A3
  A3: cmacr a1, r6, r6 d1>A2 }
{ A1: cmacr a2, r10, r14 o2>A2
  A2: cmacr a2, r10, r14 d2>A1
  A3: cmacr a3, r16, r7 o3>A0
  A0: cmacr a3, r16, r7 d3>A3 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: accr r20, a0 o4>A2
  A2: accr r20, a0 d4>A0
  A1: accrh r21, a0 o5>A3
  A3: accrh r21, a0 d5>A1 }
{ A2: accr r22, a1 o6>A0
  A0: accr r22, a1 d6>A2
  A3: accrh r23, a1 o7>A1
  A1: accrh r23, a1 d7>A3 }
{ A0: accr r24, a2 o8>A3
  A3: accr r24, a2 d8>A0
  A2: accrh r25, a2 o9>A1
  A1: accrh r25, a2 d9>A2 }
{ A1: accr r26, a3 o10>A0
  A0: accr r26, a3 d10>A1
  A3: accrh r27, a3 o11>A2
  A2: accrh r27, a3 d11>A3 }
{ A0: accw a0, r7 o12>A1 zero
  A1: accw a0, r7 d12>A0 zero
  A2: accw a1, r6 o13>A3 zero
  A3: accw a1, r6 d13>A2 zero }
{ A1: accw a2, r5 o14>A2 zero
  A2: accw a2, r5 d14>A1 zero
  A3: accw a3, r4 o15>A0 zero uns1
  A0: accw a3, r4 d15>A3 zero uns1 }
{ A0: cmacr a0, r8, r9 o0>A2 neg
  A2: cmacr a0, r8, r9 d0>A0 neg
  A1: cmacr a1, r6, r6 o1>A3 neg
  A3: cmacr a1, r6, r6 d1>A1 neg }
{ A2: cmacr a2, r10, r14 o2>A0 neg
  A0: cmacr a2, r10, r14 d2>A2 neg
  A3: cmacr a3, r16, r7 o3>A1 neg
  A1: cmacr a3, r16, r7 d3>A3 neg }
{ A0: cmacr a0, r8, r9 o4>A3 neg
  A3: cmacr a0, r8, r9 d4>A0 neg
  A2: cmacr a1, r6, r6 o5>A1 neg
  A1: cmacr a1, r6, r6 d5>A2 neg }
{ A1: cmacr a2, r10, r14 o6>A0 neg
  A0: cmacr a2, r10, r14 d6>A1 neg
  A3: cmacr a3, r16, r7 o7>A2 neg
  A2: cmacr a3, r16, r7 d7>A3 neg }
{ A0: accr r28, a0 o8>A1
  A1: accr r28, a0 d8>A0
  A2: accrh r29, a0 o9>A3
  A3: accrh r29, a0 d9>A2 }
{ A1: accr r30, a1 o10>A2
  A2: accr r30, a1 d10>A1
  A3: accrh r31, a1 o11>A0
  A0: accrh r31, a1 d11>A3 }
{ A0: accr r32, a2 o12>A2
  A2: accr r32, a2 d12>A0
  A1: accrh r33, a2 o13>A3
  A3: accrh r33, a2 d13>A1 }
{ A2: accr r34, a3 o14>A0
  A0: accr r34, a3 d14>A2
  A3: accrh r35, a3 o15>A1
  A1: accrh r35, a3 d15>A3 }
{ A0: accw a0, r7 o0>A3 zero
  A3: accw a0, r7 d0>A0 zero
  A2: accw a1, r6 o1>A1 zero
  A1: accw a1, r6 d1>A2 zero }
{ A1: accw a2, r5 o2>A0 zero
  A0: accw a2, r5 d2>A1 zero
  A3: accw a3, r4 o3>A2 zero uns1
  A2: accw a3, r4 d3>A3 zero uns1 }
{ A0: cmacr a0, r8, r9 o4>A1 zero
  A1: cmacr a0, r8, r9 d4>A0 zero
  A2: cmacr a1, r6, r6 o5>A3 zero
  A3: cmacr a1, r6, r6 d5>A2 zero }
{ A1: cmacr a2, r10, r14 o6>A2 zero
  A2: cmacr a2, r10, r14 d6>A1 zero
  A3: cmacr a3, r16, r7 o7>A0 zero
  A0: cmacr a3, r16, r7 d7>A3 zero }
{ A0: cmacr a0, r8, r9 o8>A2 zero
  A2: cmacr a0, r8, r9 d8>A0 zero
  A1: cmacr a1, r6, r6 o9>A3 zero
  A3: cmacr a1, r6, r6 d9>A1 zero }
{ A2: cmacr a2, r10, r14 o10>A0 zero
  A0: cmacr a2, r10, r14 d10>A2 zero
  A3: cmacr a3, r16, r7 o11>A1 zero
  A1: cmacr a3, r16, r7 d11>A3 zero }
{ A0: accr r36, a0 o12>A3
  A3: accr r36, a0 d12>A0
  A2: accrh r37, a0 o13>A1
  A1: accrh r37, a0 d13>A2 }
{ A1: accr r38, a1 o14>A0
  A0: accr r38, a1 d14>A1
  A3: accrh r39, a1 o15>A2
  A2: accrh r39, a1 d15>A3 }
{ A0: accr r40, a2 o0>A1
  A1: accr r40, a2 d0>A0
  A2: accrh r41, a2 o1>A3
  A3: accrh r41, a2 d1>A2 }
{ A1: accr r42, a3 o2>A2
  A2: accr r42, a3 d2>A1
  A3: accrh r43, a3 o3>A0
  A0: accrh r43, a3 d3>A3 }
{ A0: accw a0, r7 o4>A2 zero
  A2: accw a0, r7 d4>A0 zero
  A1: accw a1, r6 o5>A3 zero
  A3: accw a1, r6 d5>A1 zero }
{ A2: accw a2, r5 o6>A0 zero
  A0: accw a2, r5 d6>A2 zero
  A3: accw a3, r4 o7>A1 zero uns1
  A1: accw a3, r4 d7>A3 zero uns1 }
{ A0: cmacr a0, r8, r9 o8>A3 neg zero
  A3: cmacr a0, r8, r9 d8>A0 neg zero
  A2: cmacr a1, r6, r6 o9>A1 neg zero
  A1: cmacr a1, r6, r6 d9>A2 neg zero }
{ A1: cmacr a2, r10, r14 o10>A0 neg zero
  A0: cmacr a2, r10, r14 d10>A1 neg zero
  A3: cmacr a3, r16, r7 o11>A2 neg zero
  A2: cmacr a3, r16, r7 d11>A3 neg zero }
{ A0: cmacr a0, r8, r9 o12>A1 neg zero
  A1: cmacr a0, r8, r9 d12>A0 neg zero
  A2: cmacr a1, r6, r6 o13>A3 neg zero
  A3: cmacr a1, r6, r6 d13>A2 neg zero }
{ A1: cmacr a2, r10, r14 o14>A2 neg zero
  A2: cmacr a2, r10, r14 d14>A1 neg zero
  A3: cmacr a3, r16, r7 o15>A0 neg zero
  A0: cmacr a3, r16, r7 d15>A3 neg zero }
{ A0: accr r44, a0 o0>A2
  A2: accr r44, a0 d0>A0
  A1: accrh r45, a0 o1>A3
  A3: accrh r45, a0 d1>A1 }
{ A2: accr r46, a1 o2>A0
  A0: accr r46, a1 d2>A2
  A3: accrh r47, a1 o3>A1
  A1: accrh r47, a1 d3>A3 }
{ A0: accr r48, a2 o4>A3
  A3: accr r48, a2 d4>A0
  A2: accrh r49, a2 o5>A1
  A1: accrh r49, a2 d5>A2 }
{ A1: accr r50, a3 o6>A0
  A0: accr r50, a3 d6>A1
  A3: accrh r51, a3 o7>A2
  A2: accrh r51, a3 d7>A3 }
{ A0: accw a0, r7 o8>A1 zero
  A1: accw a0, r7 d8>A0 zero
  A2: accw a1, r6 o9>A3 zero
  A3: accw a1, r6 d9>A2 zero }
{ A1: accw a2, r5 o10>A2 zero
  A2: accw a2, r5 d10>A1 zero
  A3: accw a3, r4 o11>A0 zero uns1
  A0: accw a3, r4 d11>A3 zero uns1 }
{ A0: cmacr a0, r8, r9 o12>A2 uns1 uns2
  A2: cmacr a0, r8, r9 d12>A0 uns1 uns2
  A1: cmacr a1, r6, r6 o13>A3 uns1 uns2
  A3: cmacr a1, r6, r6 d13>A1 uns1 uns2 }
{ A2: cmacr a2, r10, r14 o14>A0 uns1 uns2
  A0: cmacr a2, r10, r14 d14>A2 uns1 uns2
  A3: cmacr a3, r16, r7 o15>A1 uns1 uns2
  A1: cmacr a3, r16, r7 d15>A3 uns1 uns2 }
{ A0: cmacr a0, r8, r9 o0>A3 uns1 uns2
  A3: cmacr a0, r8, r9 d0>A0 uns1 uns2
  A2: cmacr a1, r6, r6 o1>A1 uns1 uns2
  A1: cmacr a1, r6, r6 d1>A2 uns1 uns2 }
{ A1: cmacr a2, r10, r14 o2>A0 uns1 uns2
  A0: cmacr a2, r10, r14 d2>A1 uns1 uns2
  A3: cmacr a3, r16, r7 o3>A2 uns1 uns2
  A2: cmacr a3, r16, r7 d3>A3 uns1 uns2 }
{ A0: accr r52, a0 o4>A1
  A1: accr r52, a0 d4>A0
  A2: accrh r53, a0 o5>A3
  A3: accrh r53, a0 d5>A2 }
{ A1: accr r54, a1 o6>A2
  A2: accr r54, a1 d6>A1
  A3: accrh r55, a1 o7>A0
  A0: accrh r55, a1 d7>A3 }
{ A0: accr r56, a2 o8>A2
  A2: accr r56, a2 d8>A0
  A1: accrh r57, a2 o9>A3
  A3: accrh r57, a2 d9>A1 }
{ A2: accr r58, a3 o10>A0
  A0: accr r58, a3 d10>A2
  A3: accrh r59, a3 o11>A1
  A1: accrh r59, a3 d11>A3 }
{ A0: accw a0, r7 o12>A3 zero
  A3: accw a0, r7 d12>A0 zero
  A2: accw a1, r6 o13>A1 zero
  A1: accw a1, r6 d13>A2 zero }
{ A1: accw a2, r5 o14>A0 zero
  A0: accw a2, r5 d14>A1 zero
  A3: accw a3, r4 o15>A2 zero uns1
  A2: accw a3, r4 d15>A3 zero uns1 }
{ A0: cmaci a0, r8, r9 o0>A1
  A1: cmaci a0, r8, r9 d0>A0
  A2: cmaci a1, r6, r6 o1>A3
  A3: cmaci a1, r6, r6 d1>A2 }
{ A1: cmaci a2, r10, r14 o2>A2
  A2: cmaci a2, r10, r14 d2>A1
  A3: cmaci a3, r16, r7 o3>A0
  A0: cmaci a3, r16, r7 d3>A3 }
{ A0: cmaci a0, r8, r9 o4>A2
  A2: cmaci a0, r8, r9 d4>A0
  A1: cmaci a1, r6, r6 o5>A3
  A3: cmaci a1, r6, r6 d5>A1 }
{ A2: cmaci a2, r10, r14 o6>A0
  A0: cmaci a2, r10, r14 d6>A2
  A3: cmaci a3, r16, r7 o7>A1
  A1: cmaci a3, r16, r7 d7>A3 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: accr r20, a0 o8>A3
  A3: accr r20, a0 d8>A0
  A2: accrh r21, a0 o9>A1
  A1: accrh r21, a0 d9>A2 }
{ A1: accr r22, a1 o10>A0
  A0: accr r22, a1 d10>A1
  A3: accrh r23, a1 o11>A2
  A2: accrh r23, a1 d11>A3 }
{ A0: accr r24, a2 o12>A1
  A1: accr r24, a2 d12>A0
  A2: accrh r25, a2 o13>A3
  A3: accrh r25, a2 d13>A2 }
{ A1: accr r26, a3 o14>A2
  A2: accr r26, a3 d14>A1
  A3: accrh r27, a3 o15>A0
  A0: accrh r27, a3 d15>A3 }
{ A0: accw a0, r7 o0>A2 zero
  A2: accw a0, r7 d0>A0 zero
  A1: accw a1, r6 o1>A3 zero
  A3: accw a1, r6 d1>A1 zero }
{ A2: accw a2, r5 o2>A0 zero
  A0: accw a2, r5 d2>A2 zero
  A3: accw a3, r4 o3>A1 zero uns1
  A1: accw a3, r4 d3>A3 zero uns1 }
{ A0: cmaci a0, r8, r9 o4>A3 neg
  A3: cmaci a0, r8, r9 d4>A0 neg
  A2: cmaci a1, r6, r6 o5>A1 neg
  A1: cmaci a1, r6, r6 d5>A2 neg }
{ A1: cmaci a2, r10, r14 o6>A0 neg
  A0: cmaci a2, r10, r14 d6>A1 neg
  A3: cmaci a3, r16, r7 o7>A2 neg
  A2: cmaci a3, r16, r7 d7>A3 neg }
{ A0: cmaci a0, r8, r9 o8>A1 neg
  A1: cmaci a0, r8, r9 d8>A0 neg
  A2: cmaci a1, r6, r6 o9>A3 neg
  A3: cmaci a1, r6, r6 d9>A2 neg }
{ A1: cmaci a2, r10, r14 o10>A2 neg
  A2: cmaci a2, r10, r14 d10>A1 neg
  A3: cmaci a3, r16, r7 o11>A0 neg
  A0: cmaci a3, r16, r7 d11>A3 neg }
{ A0: accr r28, a0 o12>A2
  A2: accr r28, a0 d12>A0
  A1: accrh r29, a0 o13>A3
  A3: accrh r29, a0 d13>A1 }
{ A2: accr r30, a1 o14>A0
  A0: accr r30, a1 d14>A2
  A3: accrh r31, a1 o15>A1
  A1: accrh r31, a1 d15>A3 }
{ A0: accr r32, a2 o0>A3
  A3: accr r32, a2 d0>A0
  A2: accrh r33, a2 o1>A1
  A1: accrh r33, a2 d1>A2 }
{ A1: accr r34, a3 o2>A0
  A0: accr r34, a3 d2>A1
  A3: accrh r35, a3 o3>A2
  A2: accrh r35, a3 d3>A3 }
{ A0: accw a0, r7 o4>A1 zero
  A1: accw a0, r7 d4>A0 zero
  A2: accw a1, r6 o5>A3 zero
  A3: accw a1, r6 d5>A2 zero }
{ A1: accw a2, r5 o6>A2 zero
  A2: accw a2, r5 d6>A1 zero
  A3: accw a3, r4 o7>A0 zero uns1
  A0: accw a3, r4 d7>A3 zero uns1 }
{ A0: cmaci a0, r8, r9 o8>A2 zero
  A2: cmaci a0, r8, r9 d8>A0 zero
  A1: cmaci a1, r6, r6 o9>A3 zero
  A3: cmaci a1, r6, r6 d9>A1 zero }
{ A2: cmaci a2, r10, r14 o10>A0 zero
  A0: cmaci a2, r10, r14 d10>A2 zero
  A3: cmaci a3, r16, r7 o11>A1 zero
  A1: cmaci a3, r16, r7 d11>A3 zero }
{ A0: cmaci a0, r8, r9 o12>A3 zero
  A3: cmaci a0, r8, r9 d12>A0 zero
  A2: cmaci a1, r6, r6 o13>A1 zero
  A1: cmaci a1, r6, r6 d13>A2 zero }
{ A1: cmaci a2, r10, r14 o14>A0 zero
  A0: cmaci a2, r10, r14 d14>A1 zero
  A3: cmaci a3, r16, r7 o15>A2 zero
  A2: cmaci a3, r16, r7 d15>A3 zero }
{ A0: accr r36, a0 o0>A1
  A1: accr r36, a0 d0>A0
  A2: accrh r37, a0 o1>A3
  A3: accrh r37, a0 d1>A2 }
{ A1: accr r38, a1 o2>A2
  A2: accr r38, a1 d2>A1
  A3: accrh r39, a1 o3>A0
  A0: accrh r39, a1 d3>A3 }
{ A0: accr r40, a2 o4>A2
  A2: accr r40, a2 d4>A0
  A1: accrh r41, a2 o5>A3
  A3: accrh r41, a2 d5>A1 }
{ A2: accr r42, a3 o6>A0
  A0: accr r42, a3 d6>A2
  A3: accrh r43, a3 o7>A1
  A1: accrh r43, a3 d7>A3 }
{ A0: accw a0, r7 o8>A3 zero
  A3: accw a0, r7 d8>A0 zero
  A2: accw a1, r6 o9>A1 zero
  A1: accw a1, r6 d9>A2 zero }
{ A1: accw a2, r5 o10>A0 zero
  A0: accw a2, r5 d10>A1 zero
  A3: accw a3, r4 o11>A2 zero uns1
  A2: accw a3, r4 d11>A3 zero uns1 }
{ A0: cmaci a0, r8, r9 o12>A1 neg zero
  A1: cmaci a0, r8, r9 d12>A0 neg zero
  A2: cmaci a1, r6, r6 o13>A3 neg zero
  A3: cmaci a1, r6, r6 d13>A2 neg zero }
{ A1: cmaci a2, r10, r14 o14>A2 neg zero
  A2: cmaci a2, r10, r14 d14>A1 neg zero
  A3: cmaci a3, r16, r7 o15>A0 neg zero
  A0: cmaci a3, r16, r7 d15>A3 neg zero }
{ A0: cmaci a0, r8, r9 o0>A2 neg zero
  A2: cmaci a0, r8, r9 d0>A0 neg zero
  A1: cmaci a1, r6, r6 o1>A3 neg zero
  A3: cmaci a1, r6, r6 d1>A1 neg zero }
{ A2: cmaci a2, r10, r14 o2>A0 neg zero
  A0: cmaci a2, r10, r14 d2>A2 neg zero
  A3: cmaci a3, r16, r7 o3>A1 neg zero
  A1: cmaci a3, r16, r7 d3>A3 neg zero }
{ A0: accr r44, a0 o4>A3
  A3: accr r44, a0 d4>A0
  A2: accrh r45, a0 o5>A1
  A1: accrh r45, a0 d5>A2 }
{ A1: accr r46, a1 o6>A0
  A0: accr r46, a1 d6>A1
  A3: accrh r47, a1 o7>A2
  A2: accrh r47, a1 d7>A3 }
{ A0: accr r48, a2 o8>A1
  A1: accr r48, a2 d8>A0
  A2: accrh r49, a2 o9>A3
  A3: accrh r49, a2 d9>A2 }
{ A1: accr r50, a3 o10>A2
  A2: accr r50, a3 d10>A1
  A3: accrh r51, a3 o11>A0
  A0: accrh r51, a3 d11>A3 }
{ A0: accw a0, r7 o12>A2 zero
  A2: accw a0, r7 d12>A0 zero
  A1: accw a1, r6 o13>A3 zero
  A3: accw a1, r6 d13>A1 zero }
{ A2: accw a2, r5 o14>A0 zero
  A0: accw a2, r5 d14>A2 zero
  A3: accw a3, r4 o15>A1 zero uns1
  A1: accw a3, r4 d15>A3 zero uns1 }
{ A0: cmaci a0, r8, r9 o0>A3 uns1 uns2
  A3: cmaci a0, r8, r9 d0>A0 uns1 uns2
  A2: cmaci a1, r6, r6 o1>A1 uns1 uns2
  A1: cmaci a1, r6, r6 d1>A2 uns1 uns2 }
{ A1: cmaci a2, r10, r14 o2>A0 uns1 uns2
  A0: cmaci a2, r10, r14 d2>A1 uns1 uns2
  A3: cmaci a3, r16, r7 o3>A2 uns1 uns2
  A2: cmaci a3, r16, r7 d3>A3 uns1 uns2 }
{ A0: cmaci a0, r8, r9 o4>A1 uns1 uns2
  A1: cmaci a0, r8, r9 d4>A0 uns1 uns2
  A2: cmaci a1, r6, r6 o5>A3 uns1 uns2
  A3: cmaci a1, r6, r6 d5>A2 uns1 uns2 }
{ A1: cmaci a2, r10, r14 o6>A2 uns1 uns2
  A2: cmaci a2, r10, r14 d6>A1 uns1 uns2
  A3: cmaci a3, r16, r7 o7>A0 uns1 uns2
  A0: cmaci a3, r16, r7 d7>A3 uns1 uns2 }
{ A0: accr r52, a0 o8>A2
  A2: accr r52, a0 d8>A0
  A1: accrh r53, a0 o9>A3
  A3: accrh r53, a0 d9>A1 }
{ A2: accr r54, a1 o10>A0
  A0: accr r54, a1 d10>A2
  A3: accrh r55, a1 o11>A1
  A1: accrh r55, a1 d11>A3 }
{ A0: accr r56, a2 o12>A3
  A3: accr r56, a2 d12>A0
  A2: accrh r57, a2 o13>A1
  A1: accrh r57, a2 d13>A2 }
{ A1: accr r58, a3 o14>A0
  A0: accr r58, a3 d14>A1
  A3: accrh r59, a3 o15>A2
  A2: accrh r59, a3 d15>A3 }
{ A0: accw a0, r7 o0>A1 zero
  A1: accw a0, r7 d0>A0 zero
  A2: accw a1, r6 o1>A3 zero
  A3: accw a1, r6 d1>A2 zero }
{ A1: accw a2, r5 o2>A2 zero
  A2: accw a2, r5 d2>A1 zero
  A3: accw a3, r4 o3>A0 zero uns1
  A0: accw a3, r4 d3>A3 zero uns1 }
{ A0: mac32 a0, r8, r9 o4>A2
  A2: mac32 a0, r8, r9 d4>A0
  A1: mac32 a1, r6, r6 o5>A3
  A3: mac32 a1, r6, r6 d5>A1 }
{ A2: mac32 a2, r10, r14 o6>A0
  A0: mac32 a2, r10, r14 d6>A2
  A3: mac32 a3, r16, r7 o7>A1
  A1: mac32 a3, r16, r7 d7>A3 }
{ A0: mac32 a0, r8, r9 o8>A3
  A3: mac32 a0, r8, r9 d8>A0
  A2: mac32 a1, r6, r6 o9>A1
  A1: mac32 a1, r6, r6 d9>A2 }
{ A1: mac32 a2, r10, r14 o10>A0
  A0: mac32 a2, r10, r14 d10>A1
  A3: mac32 a3, r16, r7 o11>A2
  A2: mac32 a3, r16, r7 d11>A3 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: accr r20, a0 o12>A1
  A1: accr r20, a0 d12>A0
  A2: accrh r21, a0 o13>A3
  A3: accrh r21, a0 d13>A2 }
{ A1: accr r22, a1 o14>A2
  A2: accr r22, a1 d14>A1
  A3: accrh r23, a1 o15>A0
  A0: accrh r23, a1 d15>A3 }
{ A0: accr r24, a2 o0>A2
  A2: accr r24, a2 d0>A0
  A1: accrh r25, a2 o1>A3
  A3: accrh r25, a2 d1>A1 }
{ A2: accr r26, a3 o2>A0
  A0: accr r26, a3 d2>A2
  A3: accrh r27, a3 o3>A1
  A1: accrh r27, a3 d3>A3 }
{ A0: accw a0, r7 o4>A3 zero
  A3: accw a0, r7 d4>A0 zero
  A2: accw a1, r6 o5>A1 zero
  A1: accw a1, r6 d5>A2 zero }
{ A1: accw a2, r5 o6>A0 zero
  A0: accw a2, r5 d6>A1 zero
  A3: accw a3, r4 o7>A2 zero uns1
  A2: accw a3, r4 d7>A3 zero uns1 }
{ A0: mac32 a0, r8, r9 o8>A1 neg
  A1: mac32 a0, r8, r9 d8>A0 neg
  A2: mac32 a1, r6, r6 o9>A3 neg
  A3: mac32 a1, r6, r6 d9>A2 neg }
{ A1: mac32 a2, r10, r14 o10>A2 neg
  A2: mac32 a2, r10, r14 d10>A1 neg
  A3: mac32 a3, r16, r7 o11>A0 neg
  A0: mac32 a3, r16, r7 d11>A3 neg }
{ A0: mac32 a0, r8, r9 o12>A2 neg
  A2: mac32 a0, r8, r9 d12>A0 neg
  A1: mac32 a1, r6, r6 o13>A3 neg
  A3: mac32 a1, r6, r6 d13>A1 neg }
{ A2: mac32 a2, r10, r14 o14>A0 neg
  A0: mac32 a2, r10, r14 d14>A2 neg
  A3: mac32 a3, r16, r7 o15>A1 neg
  A1: mac32 a3, r16, r7 d15>A3 neg }
{ A0: accr r28, a0 o0>A3
  A3: accr r28, a0 d0>A0
  A2: accrh r29, a0 o1>A1
  A1: accrh r29, a0 d1>A2 }
{ A1: accr r30, a1 o2>A0
  A0: accr r30, a1 d2>A1
  A3: accrh r31, a1 o3>A2
  A2: accrh r31, a1 d3>A3 }
{ A0: accr r32, a2 o4>A1
  A1: accr r32, a2 d4>A0
  A2: accrh r33, a2 o5>A3
  A3: accrh r33, a2 d5>A2 }
{ A1: accr r34, a3 o6>A2
  A2: accr r34, a3 d6>A1
  A3: accrh r35, a3 o7>A0
  A0: accrh r35, a3 d7>A3 }
{ A0: accw a0, r7 o8>A2 zero
  A2: accw a0, r7 d8>A0 zero
  A1: accw a1, r6 o9>A3 zero
  A3: accw a1, r6 d9>A1 zero }
{ A2: accw a2, r5 o10>A0 zero
  A0: accw a2, r5 d10>A2 zero
  A3: accw a3, r4 o11>A1 zero uns1
  A1: accw a3, r4 d11>A3 zero uns1 }
{ A0: mac32 a0, r8, r9 o12>A3 zero
  A3: mac32 a0, r8, r9 d12>A0 zero
  A2: mac32 a1, r6, r6 o13>A1 zero
  A1: mac32 a1, r6, r6 d13>A2 zero }
{ A1: mac32 a2, r10, r14 o14>A0 zero
  A0: mac32 a2, r10, r14 d14>A1 zero
  A3: mac32 a3, r16, r7 o15>A2 zero
  A2: mac32 a3, r16, r7 d15>A3 zero }
{ A0: mac32 a0, r8, r9 o0>A1 zero
  A1: mac32 a0, r8, r9 d0>A0 zero
  A2: mac32 a1, r6, r6 o1>A3 zero
  A3: mac32 a1, r6, r6 d1>A2 zero }
{ A1: mac32 a2, r10, r14 o2>A2 zero
  A2: mac32 a2, r10, r14 d2>A1 zero
  A3: mac32 a3, r16, r7 o3>A0 zero
  A0: mac32 a3, r16, r7 d3>A3 zero }
{ A0: accr r36, a0 o4>A2
  A2: accr r36, a0 d4>A0
  A1: accrh r37, a0 o5>A3
  A3: accrh r37, a0 d5>A1 }
{ A2: accr r38, a1 o6>A0
  A0: accr r38, a1 d6>A2
  A3: accrh r39, a1 o7>A1
  A1: accrh r39, a1 d7>A3 }
{ A0: accr r40, a2 o8>A3
  A3: accr r40, a2 d8>A0
  A2: accrh r41, a2 o9>A1
  A1: accrh r41, a2 d9>A2 }
{ A1: accr r42, a3 o10>A0
  A0: accr r42, a3 d10>A1
  A3: accrh r43, a3 o11>A2
  A2: accrh r43, a3 d11>A3 }
{ A0: accw a0, r7 o12>A1 zero
  A1: accw a0, r7 d12>A0 zero
  A2: accw a1, r6 o13>A3 zero
  A3: accw a1, r6 d13>A2 zero }
{ A1: accw a2, r5 o14>A2 zero
  A2: accw a2, r5 d14>A1 zero
  A3: accw a3, r4 o15>A0 zero uns1
  A0: accw a3, r4 d15>A3 zero uns1 }
{ A0: mac32 a0, r8, r9 o0>A2 neg zero
  A2: mac32 a0, r8, r9 d0>A0 neg zero
  A1: mac32 a1, r6, r6 o1>A3 neg zero
  A3: mac32 a1, r6, r6 d1>A1 neg zero }
{ A2: mac32 a2, r10, r14 o2>A0 neg zero
  A0: mac32 a2, r10, r14 d2>A2 neg zero
  A3: mac32 a3, r16, r7 o3>A1 neg zero
  A1: mac32 a3, r16, r7 d3>A3 neg zero }
{ A0: mac32 a0, r8, r9 o4>A3 neg zero
  A3: mac32 a0, r8, r9 d4>A0 neg zero
  A2: mac32 a1, r6, r6 o5>A1 neg zero
  A1: mac32 a1, r6, r6 d5>A2 neg zero }
{ A1: mac32 a2, r10, r14 o6>A0 neg zero
  A0: mac32 a2, r10, r14 d6>A1 neg zero
  A3: mac32 a3, r16, r7 o7>A2 neg zero
  A2: mac32 a3, r16, r7 d7>A3 neg zero }
{ A0: accr r44, a0 o8>A1
  A1: accr r44, a0 d8>A0
  A2: accrh r45, a0 o9>A3
  A3: accrh r45, a0 d9>A2 }
{ A1: accr r46, a1 o10>A2
  A2: accr r46, a1 d10>A1
  A3: accrh r47, a1 o11>A0
  A0: accrh r47, a1 d11>A3 }
{ A0: accr r48, a2 o12>A2
  A2: accr r48, a2 d12>A0
  A1: accrh r49, a2 o13>A3
  A3: accrh r49, a2 d13>A1 }
{ A2: accr r50, a3 o14>A0
  A0: accr r50, a3 d14>A2
  A3: accrh r51, a3 o15>A1
  A1: accrh r51, a3 d15>A3 }
{ A0: accw a0, r7 o0>A3 zero
  A3: accw a0, r7 d0>A0 zero
  A2: accw a1, r6 o1>A1 zero
  A1: accw a1, r6 d1>A2 zero }
{ A1: accw a2, r5 o2>A0 zero
  A0: accw a2, r5 d2>A1 zero
  A3: accw a3, r4 o3>A2 zero uns1
  A2: accw a3, r4 d3>A3 zero uns1 }
{ A0: mac32 a0, r8, r9 o4>A1 uns1 uns2
  A1: mac32 a0, r8, r9 d4>A0 uns1 uns2
  A2: mac32 a1, r6, r6 o5>A3 uns1 uns2
  A3: mac32 a1, r6, r6 d5>A2 uns1 uns2 }
{ A1: mac32 a2, r10, r14 o6>A2 uns1 uns2
  A2: mac32 a2, r10, r14 d6>A1 uns1 uns2
  A3: mac32 a3, r16, r7 o7>A0 uns1 uns2
  A0: mac32 a3, r16, r7 d7>A3 uns1 uns2 }
{ A0: mac32 a0, r8, r9 o8>A2 uns1 uns2
  A2: mac32 a0, r8, r9 d8>A0 uns1 uns2
  A1: mac32 a1, r6, r6 o9>A3 uns1 uns2
  A3: mac32 a1, r6, r6 d9>A1 uns1 uns2 }
{ A2: mac32 a2, r10, r14 o10>A0 uns1 uns2
  A0: mac32 a2, r10, r14 d10>A2 uns1 uns2
  A3: mac32 a3, r16, r7 o11>A1 uns1 uns2
  A1: mac32 a3, r16, r7 d11>A3 uns1 uns2 }
{ A0: accr r52, a0 o12>A3
  A3: accr r52, a0 d12>A0
  A2: accrh r53, a0 o13>A1
  A1: accrh r53, a0 d13>A2 }
{ A1: accr r54, a1 o14>A0
  A0: accr r54, a1 d14>A1
  A3: accrh r55, a1 o15>A2
  A2: accrh r55, a1 d15>A3 }
{ A0: accr r56, a2 o0>A1
  A1: accr r56, a2 d0>A0
  A2: accrh r57, a2 o1>A3
  A3: accrh r57, a2 d1>A2 }
{ A1: accr r58, a3 o2>A2
  A2: accr r58, a3 d2>A1
  A3: accrh r59, a3 o3>A0
  A0: accrh r59, a3 d3>A3 }
{ A0: accw a0, r7 o4>A2 zero
  A2: accw a0, r7 d4>A0 zero
  A1: accw a1, r6 o5>A3 zero
  A3: accw a1, r6 d5>A1 zero }
{ A2: accw a2, r5 o6>A0 zero
  A0: accw a2, r5 d6>A2 zero
  A3: accw a3, r4 o7>A1 zero uns1
  A1: accw a3, r4 d7>A3 zero uns1 }
{ A0: mac32 a0, r8, r9 o8>A3 q31
  A3: mac32 a0, r8, r9 d8>A0 q31
  A2: mac32 a1, r6, r6 o9>A1 q31
  A1: mac32 a1, r6, r6 d9>A2 q31 }
{ A1: mac32 a2, r10, r14 o10>A0 q31
  A0: mac32 a2, r10, r14 d10>A1 q31
  A3: mac32 a3, r16, r7 o11>A2 q31
  A2: mac32 a3, r16, r7 d11>A3 q31 }
{ A0: mac32 a0, r8, r9 o12>A1 q31
  A1: mac32 a0, r8, r9 d12>A0 q31
  A2: mac32 a1, r6, r6 o13>A3 q31
  A3: mac32 a1, r6, r6 d13>A2 q31 }
{ A1: mac32 a2, r10, r14 o14>A2 q31
  A2: mac32 a2, r10, r14 d14>A1 q31
  A3: mac32 a3, r16, r7 o15>A0 q31
  A0: mac32 a3, r16, r7 d15>A3 q31 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: accr r20, a0 o0>A2
  A2: accr r20, a0 d0>A0
  A1: accrh r21, a0 o1>A3
  A3: accrh r21, a0 d1>A1 }
{ A2: accr r22, a1 o2>A0
  A0: accr r22, a1 d2>A2
  A3: accrh r23, a1 o3>A1
  A1: accrh r23, a1 d3>A3 }
{ A0: accr r24, a2 o4>A3
  A3: accr r24, a2 d4>A0
  A2: accrh r25, a2 o5>A1
  A1: accrh r25, a2 d5>A2 }
{ A1: accr r26, a3 o6>A0
  A0: accr r26, a3 d6>A1
  A3: accrh r27, a3 o7>A2
  A2: accrh r27, a3 d7>A3 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8

; ACCW AND 40-BIT SATURATION
{ A0: accw a4, r5 o8>A1 zero
  A1: accw a4, r5 d8>A0 zero
  A2: accw a5, r6 o9>A3 zero
  A3: accw a5, r6 d9>A2 zero }
{ A1: accw a4, r5 o10>A2
  A2: accw a4, r5 d10>A1
  A3: accw a5, r6 o11>A0 neg
  A0: accw a5, r6 d11>A3 neg }
{ A0: mac32 a4, r5, r5 o12>A2
  A2: mac32 a4, r5, r5 d12>A0
  A1: mac32 a5, r6, r5 o13>A3
  A3: mac32 a5, r6, r5 d13>A1 }
{ A2: mac32 a4, r5, r5 o14>A0
  A0: mac32 a4, r5, r5 d14>A2
  A3: mac32 a5, r6, r5 o15>A1
  A1: mac32 a5, r6, r5 d15>A3 }
{ A0: mac32 a4, r5, r5 o0>A3
  A3: mac32 a4, r5, r5 d0>A0
  A2: mac32 a5, r6, r5 o1>A1
  A1: mac32 a5, r6, r5 d1>A2 }
{ A1: accw a6, r4 o2>A0 uns1
  A0: accw a6, r4 d2>A1 uns1
  A3: accw a7, r3 o3>A2 neg zero
  A2: accw a7, r3 d3>A3 neg zero }
{ A0: accr r20, a4 o4>A1
  A1: accr r20, a4 d4>A0
  A2: accrh r21, a4 o5>A3
  A3: accrh r21, a4 d5>A2 }
{ A1: accr r22, a5 o6>A2
  A2: accr r22, a5 d6>A1
  A3: accrh r23, a5 o7>A0
  A0: accrh r23, a5 d7>A3 }
{ A0: accr r24, a6 o8>A2
  A2: accr r24, a6 d8>A0
  A1: accrh r25, a6 o9>A3
  A3: accrh r25, a6 d9>A1 }
{ A2: accr r26, a7 o10>A0
  A0: accr r26, a7 d10>A2
  A3: accrh r27, a7 o11>A1
  A1: accrh r27, a7 d11>A3 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8

; EXTRACT
{ A0: accw a0, r7 o12>A3 zero
  A3: accw a0, r7 d12>A0 zero
  A2: accw a1, r6 o13>A1 zero
  A1: accw a1, r6 d13>A2 zero }
{ A1: mac32 a0, r7, r16 o14>A0
  A0: mac32 a0, r7, r16 d14>A1
  A3: mac32 a1, r6, r17 o15>A2
  A2: mac32 a1, r6, r17 d15>A3 }
{ A0: accw a2, r9 o0>A1 zero
  A1: accw a2, r9 d0>A0 zero
  A2: accw a3, r8 o1>A3 zero
  A3: accw a3, r8 d1>A2 zero }
{ A1: mac a2, r9, r9 o2>A2
  A2: mac a2, r9, r9 d2>A1
  A3: mac a3, r14, r14 o3>A0 neg
  A0: mac a3, r14, r14 d3>A3 neg }
{ A0: extr r20, a0, 0 o4>A2 rnd=0 sat=0
  A2: extr r20, a0, 0 d4>A0 rnd=0 sat=0
  A1: extr r21, a0, 0 o5>A3 rnd=0 sat=3
  A3: extr r21, a0, 0 d5>A1 rnd=0 sat=3 }
{ A2: extr r22, a0, 0 o6>A0 rnd=1 sat=2
  A0: extr r22, a0, 0 d6>A2 rnd=1 sat=2
  A3: extr r23, a0, 0 o7>A1 rnd=2 sat=1
  A1: extr r23, a0, 0 d7>A3 rnd=2 sat=1 }
{ A0: extr r24, a0, 0 o8>A3 rnd=3 sat=0
  A3: extr r24, a0, 0 d8>A0 rnd=3 sat=0
  A2: extr r25, a0, 0 o9>A1 rnd=3 sat=3
  A1: extr r25, a0, 0 d9>A2 rnd=3 sat=3 }
{ A1: extr r26, a1, 0 o10>A0 rnd=0 sat=2
  A0: extr r26, a1, 0 d10>A1 rnd=0 sat=2
  A3: extr r27, a1, 0 o11>A2 rnd=1 sat=1
  A2: extr r27, a1, 0 d11>A3 rnd=1 sat=1 }
{ A0: extr r28, a1, 0 o12>A1 rnd=2 sat=0
  A1: extr r28, a1, 0 d12>A0 rnd=2 sat=0
  A2: extr r29, a1, 0 o13>A3 rnd=2 sat=3
  A3: extr r29, a1, 0 d13>A2 rnd=2 sat=3 }
{ A1: extr r30, a1, 0 o14>A2 rnd=3 sat=2
  A2: extr r30, a1, 0 d14>A1 rnd=3 sat=2
  A3: extr r31, a2, 0 o15>A0 rnd=0 sat=1
  A0: extr r31, a2, 0 d15>A3 rnd=0 sat=1 }
{ A0: extr r32, a2, 0 o0>A2 rnd=1 sat=0
  A2: extr r32, a2, 0 d0>A0 rnd=1 sat=0
  A1: extr r33, a2, 0 o1>A3 rnd=1 sat=3
  A3: extr r33, a2, 0 d1>A1 rnd=1 sat=3 }
{ A2: extr r34, a2, 0 o2>A0 rnd=2 sat=2
  A0: extr r34, a2, 0 d2>A2 rnd=2 sat=2
  A3: extr r35, a2, 0 o3>A1 rnd=3 sat=1
  A1: extr r35, a2, 0 d3>A3 rnd=3 sat=1 }
{ A0: extr r36, a3, 0 o4>A3 rnd=0 sat=0
  A3: extr r36, a3, 0 d4>A0 rnd=0 sat=0
  A2: extr r37, a3, 0 o5>A1 rnd=0 sat=3
  A1: extr r37, a3, 0 d5>A2 rnd=0 sat=3 }
{ A1: extr r38, a3, 0 o6>A0 rnd=1 sat=2
  A0: extr r38, a3, 0 d6>A1 rnd=1 sat=2
  A3: extr r39, a3, 0 o7>A2 rnd=2 sat=1
  A2: extr r39, a3, 0 d7>A3 rnd=2 sat=1 }
{ A0: extr r40, a3, 0 o8>A1 rnd=3 sat=0
  A1: extr r40, a3, 0 d8>A0 rnd=3 sat=0
  A2: extr r41, a3, 0 o9>A3 rnd=3 sat=3
  A3: extr r41, a3, 0 d9>A2 rnd=3 sat=3 }
{ A1: extr r42, a0, 1 o10>A2 rnd=0 sat=2
  A2: extr r42, a0, 1 d10>A1 rnd=0 sat=2
  A3: extr r43, a0, 1 o11>A0 rnd=1 sat=1
  A0: extr r43, a0, 1 d11>A3 rnd=1 sat=1 }
{ A0: extr r44, a0, 1 o12>A2 rnd=2 sat=0
  A2: extr r44, a0, 1 d12>A0 rnd=2 sat=0
  A1: extr r45, a0, 1 o13>A3 rnd=2 sat=3
  A3: extr r45, a0, 1 d13>A1 rnd=2 sat=3 }
{ A2: extr r46, a0, 1 o14>A0 rnd=3 sat=2
  A0: extr r46, a0, 1 d14>A2 rnd=3 sat=2
  A3: extr r47, a1, 1 o15>A1 rnd=0 sat=1
  A1: extr r47, a1, 1 d15>A3 rnd=0 sat=1 }
{ A0: extr r48, a1, 1 o0>A3 rnd=1 sat=0
  A3: extr r48, a1, 1 d0>A0 rnd=1 sat=0
  A2: extr r49, a1, 1 o1>A1 rnd=1 sat=3
  A1: extr r49, a1, 1 d1>A2 rnd=1 sat=3 }
{ A1: extr r50, a1, 1 o2>A0 rnd=2 sat=2
  A0: extr r50, a1, 1 d2>A1 rnd=2 sat=2
  A3: extr r51, a1, 1 o3>A2 rnd=3 sat=1
  A2: extr r51, a1, 1 d3>A3 rnd=3 sat=1 }
{ A0: extr r52, a2, 1 o4>A1 rnd=0 sat=0
  A1: extr r52, a2, 1 d4>A0 rnd=0 sat=0
  A2: extr r53, a2, 1 o5>A3 rnd=0 sat=3
  A3: extr r53, a2, 1 d5>A2 rnd=0 sat=3 }
{ A1: extr r54, a2, 1 o6>A2 rnd=1 sat=2
  A2: extr r54, a2, 1 d6>A1 rnd=1 sat=2
  A3: extr r55, a2, 1 o7>A0 rnd=2 sat=1
  A0: extr r55, a2, 1 d7>A3 rnd=2 sat=1 }
{ A0: extr r56, a2, 1 o8>A2 rnd=3 sat=0
  A2: extr r56, a2, 1 d8>A0 rnd=3 sat=0
  A1: extr r57, a2, 1 o9>A3 rnd=3 sat=3
  A3: extr r57, a2, 1 d9>A1 rnd=3 sat=3 }
{ A2: extr r58, a3, 1 o10>A0 rnd=0 sat=2
  A0: extr r58, a3, 1 d10>A2 rnd=0 sat=2
  A3: extr r59, a3, 1 o11>A1 rnd=1 sat=1
  A1: extr r59, a3, 1 d11>A3 rnd=1 sat=1 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: extr r20, a3, 1 o12>A3 rnd=2 sat=0
  A3: extr r20, a3, 1 d12>A0 rnd=2 sat=0
  A2: extr r21, a3, 1 o13>A1 rnd=2 sat=3
  A1: extr r21, a3, 1 d13>A2 rnd=2 sat=3 }
{ A1: extr r22, a3, 1 o14>A0 rnd=3 sat=2
  A0: extr r22, a3, 1 d14>A1 rnd=3 sat=2 }
{ A0: extr r23, a0, 15 o15>A1 rnd=0 sat=0
  A1: extr r23, a0, 15 d15>A0 rnd=0 sat=0
  A2: extr r24, a0, 15 o0>A3 rnd=0 sat=3
  A3: extr r24, a0, 15 d0>A2 rnd=0 sat=3 }
{ A1: extr r25, a0, 15 o1>A2 rnd=1 sat=2
  A2: extr r25, a0, 15 d1>A1 rnd=1 sat=2
  A3: extr r26, a0, 15 o2>A0 rnd=2 sat=1
  A0: extr r26, a0, 15 d2>A3 rnd=2 sat=1 }
{ A0: extr r27, a0, 15 o3>A2 rnd=3 sat=0
  A2: extr r27, a0, 15 d3>A0 rnd=3 sat=0
  A1: extr r28, a0, 15 o4>A3 rnd=3 sat=3
  A3: extr r28, a0, 15 d4>A1 rnd=3 sat=3 }
{ A2: extr r29, a1, 15 o5>A0 rnd=0 sat=2
  A0: extr r29, a1, 15 d5>A2 rnd=0 sat=2
  A3: extr r30, a1, 15 o6>A1 rnd=1 sat=1
  A1: extr r30, a1, 15 d6>A3 rnd=1 sat=1 }
{ A0: extr r31, a1, 15 o7>A3 rnd=2 sat=0
  A3: extr r31, a1, 15 d7>A0 rnd=2 sat=0
  A2: extr r32, a1, 15 o8>A1 rnd=2 sat=3
  A1: extr r32, a1, 15 d8>A2 rnd=2 sat=3 }
{ A1: extr r33, a1, 15 o9>A0 rnd=3 sat=2
  A0: extr r33, a1, 15 d9>A1 rnd=3 sat=2
  A3: extr r34, a2, 15 o10>A2 rnd=0 sat=1
  A2: extr r34, a2, 15 d10>A3 rnd=0 sat=1 }
{ A0: extr r35, a2, 15 o11>A1 rnd=1 sat=0
  A1: extr r35, a2, 15 d11>A0 rnd=1 sat=0
  A2: extr r36, a2, 15 o12>A3 rnd=1 sat=3
  A3: extr r36, a2, 15 d12>A2 rnd=1 sat=3 }
{ A1: extr r37, a2, 15 o13>A2 rnd=2 sat=2
  A2: extr r37, a2, 15 d13>A1 rnd=2 sat=2
  A3: extr r38, a2, 15 o14>A0 rnd=3 sat=1
  A0: extr r38, a2, 15 d14>A3 rnd=3 sat=1 }
{ A0: extr r39, a3, 15 o15>A2 rnd=0 sat=0
  A2: extr r39, a3, 15 d15>A0 rnd=0 sat=0
  A1: extr r40, a3, 15 o0>A3 rnd=0 sat=3
  A3: extr r40, a3, 15 d0>A1 rnd=0 sat=3 }
{ A2: extr r41, a3, 15 o1>A0 rnd=1 sat=2
  A0: extr r41, a3, 15 d1>A2 rnd=1 sat=2
  A3: extr r42, a3, 15 o2>A1 rnd=2 sat=1
  A1: extr r42, a3, 15 d2>A3 rnd=2 sat=1 }
{ A0: extr r43, a3, 15 o3>A3 rnd=3 sat=0
  A3: extr r43, a3, 15 d3>A0 rnd=3 sat=0
  A2: extr r44, a3, 15 o4>A1 rnd=3 sat=3
  A1: extr r44, a3, 15 d4>A2 rnd=3 sat=3 }
{ A1: extr r45, a0, 16 o5>A0 rnd=0 sat=2
  A0: extr r45, a0, 16 d5>A1 rnd=0 sat=2
  A3: extr r46, a0, 16 o6>A2 rnd=1 sat=1
  A2: extr r46, a0, 16 d6>A3 rnd=1 sat=1 }
{ A0: extr r47, a0, 16 o7>A1 rnd=2 sat=0
  A1: extr r47, a0, 16 d7>A0 rnd=2 sat=0
  A2: extr r48, a0, 16 o8>A3 rnd=2 sat=3
  A3: extr r48, a0, 16 d8>A2 rnd=2 sat=3 }
{ A1: extr r49, a0, 16 o9>A2 rnd=3 sat=2
  A2: extr r49, a0, 16 d9>A1 rnd=3 sat=2
  A3: extr r50, a1, 16 o10>A0 rnd=0 sat=1
  A0: extr r50, a1, 16 d10>A3 rnd=0 sat=1 }
{ A0: extr r51, a1, 16 o11>A2 rnd=1 sat=0
  A2: extr r51, a1, 16 d11>A0 rnd=1 sat=0
  A1: extr r52, a1, 16 o12>A3 rnd=1 sat=3
  A3: extr r52, a1, 16 d12>A1 rnd=1 sat=3 }
{ A2: extr r53, a1, 16 o13>A0 rnd=2 sat=2
  A0: extr r53, a1, 16 d13>A2 rnd=2 sat=2
  A3: extr r54, a1, 16 o14>A1 rnd=3 sat=1
  A1: extr r54, a1, 16 d14>A3 rnd=3 sat=1 }
{ A0: extr r55, a2, 16 o15>A3 rnd=0 sat=0
  A3: extr r55, a2, 16 d15>A0 rnd=0 sat=0
  A2: extr r56, a2, 16 o0>A1 rnd=0 sat=3
  A1: extr r56, a2, 16 d0>A2 rnd=0 sat=3 }
{ A1: extr r57, a2, 16 o1>A0 rnd=1 sat=2
  A0: extr r57, a2, 16 d1>A1 rnd=1 sat=2
  A3: extr r58, a2, 16 o2>A2 rnd=2 sat=1
  A2: extr r58, a2, 16 d2>A3 rnd=2 sat=1 }
{ A0: extr r59, a2, 16 o3>A1 rnd=3 sat=0
  A1: extr r59, a2, 16 d3>A0 rnd=3 sat=0 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A1: extr r20, a2, 16 o4>A2 rnd=3 sat=3
  A2: extr r20, a2, 16 d4>A1 rnd=3 sat=3
  A3: extr r21, a3, 16 o5>A0 rnd=0 sat=2
  A0: extr r21, a3, 16 d5>A3 rnd=0 sat=2 }
{ A0: extr r22, a3, 16 o6>A2 rnd=1 sat=1
  A2: extr r22, a3, 16 d6>A0 rnd=1 sat=1
  A1: extr r23, a3, 16 o7>A3 rnd=2 sat=0
  A3: extr r23, a3, 16 d7>A1 rnd=2 sat=0 }
{ A2: extr r24, a3, 16 o8>A0 rnd=2 sat=3
  A0: extr r24, a3, 16 d8>A2 rnd=2 sat=3
  A3: extr r25, a3, 16 o9>A1 rnd=3 sat=2
  A1: extr r25, a3, 16 d9>A3 rnd=3 sat=2 }
{ A0: extr r26, a0, 31 o10>A3 rnd=0 sat=2
  A3: extr r26, a0, 31 d10>A0 rnd=0 sat=2
  A2: extr r27, a0, 31 o11>A1 rnd=1 sat=1
  A1: extr r27, a0, 31 d11>A2 rnd=1 sat=1 }
{ A1: extr r28, a0, 31 o12>A0 rnd=2 sat=0
  A0: extr r28, a0, 31 d12>A1 rnd=2 sat=0
  A3: extr r29, a0, 31 o13>A2 rnd=2 sat=3
  A2: extr r29, a0, 31 d13>A3 rnd=2 sat=3 }
{ A0: extr r30, a0, 31 o14>A1 rnd=3 sat=2
  A1: extr r30, a0, 31 d14>A0 rnd=3 sat=2
  A2: extr r31, a1, 31 o15>A3 rnd=0 sat=1
  A3: extr r31, a1, 31 d15>A2 rnd=0 sat=1 }
{ A1: extr r32, a1, 31 o0>A2 rnd=1 sat=0
  A2: extr r32, a1, 31 d0>A1 rnd=1 sat=0
  A3: extr r33, a1, 31 o1>A0 rnd=1 sat=3
  A0: extr r33, a1, 31 d1>A3 rnd=1 sat=3 }
{ A0: extr r34, a1, 31 o2>A2 rnd=2 sat=2
  A2: extr r34, a1, 31 d2>A0 rnd=2 sat=2
  A1: extr r35, a1, 31 o3>A3 rnd=3 sat=1
  A3: extr r35, a1, 31 d3>A1 rnd=3 sat=1 }
{ A2: extr r36, a2, 31 o4>A0 rnd=0 sat=0
  A0: extr r36, a2, 31 d4>A2 rnd=0 sat=0
  A3: extr r37, a2, 31 o5>A1 rnd=0 sat=3
  A1: extr r37, a2, 31 d5>A3 rnd=0 sat=3 }
{ A0: extr r38, a2, 31 o6>A3 rnd=1 sat=2
  A3: extr r38, a2, 31 d6>A0 rnd=1 sat=2
  A2: extr r39, a2, 31 o7>A1 rnd=2 sat=1
  A1: extr r39, a2, 31 d7>A2 rnd=2 sat=1 }
{ A1: extr r40, a2, 31 o8>A0 rnd=3 sat=0
  A0: extr r40, a2, 31 d8>A1 rnd=3 sat=0
  A3: extr r41, a2, 31 o9>A2 rnd=3 sat=3
  A2: extr r41, a2, 31 d9>A3 rnd=3 sat=3 }
{ A0: extr r42, a3, 31 o10>A1 rnd=0 sat=2
  A1: extr r42, a3, 31 d10>A0 rnd=0 sat=2
  A2: extr r43, a3, 31 o11>A3 rnd=1 sat=1
  A3: extr r43, a3, 31 d11>A2 rnd=1 sat=1 }
{ A1: extr r44, a3, 31 o12>A2 rnd=2 sat=0
  A2: extr r44, a3, 31 d12>A1 rnd=2 sat=0
  A3: extr r45, a3, 31 o13>A0 rnd=2 sat=3
  A0: extr r45, a3, 31 d13>A3 rnd=2 sat=3 }
{ A0: extr r46, a3, 31 o14>A2 rnd=3 sat=2
  A2: extr r46, a3, 31 d14>A0 rnd=3 sat=2 }
{ A2: extr r47, a0, 39 o15>A0 rnd=0 sat=0
  A0: extr r47, a0, 39 d15>A2 rnd=0 sat=0
  A3: extr r48, a0, 39 o0>A1 rnd=0 sat=3
  A1: extr r48, a0, 39 d0>A3 rnd=0 sat=3 }
{ A0: extr r49, a0, 39 o1>A3 rnd=1 sat=2
  A3: extr r49, a0, 39 d1>A0 rnd=1 sat=2
  A2: extr r50, a0, 39 o2>A1 rnd=2 sat=1
  A1: extr r50, a0, 39 d2>A2 rnd=2 sat=1 }
{ A1: extr r51, a0, 39 o3>A0 rnd=3 sat=0
  A0: extr r51, a0, 39 d3>A1 rnd=3 sat=0
  A3: extr r52, a0, 39 o4>A2 rnd=3 sat=3
  A2: extr r52, a0, 39 d4>A3 rnd=3 sat=3 }
{ A0: extr r53, a1, 39 o5>A1 rnd=0 sat=2
  A1: extr r53, a1, 39 d5>A0 rnd=0 sat=2
  A2: extr r54, a1, 39 o6>A3 rnd=1 sat=1
  A3: extr r54, a1, 39 d6>A2 rnd=1 sat=1 }
{ A1: extr r55, a1, 39 o7>A2 rnd=2 sat=0
  A2: extr r55, a1, 39 d7>A1 rnd=2 sat=0
  A3: extr r56, a1, 39 o8>A0 rnd=2 sat=3
  A0: extr r56, a1, 39 d8>A3 rnd=2 sat=3 }
{ A0: extr r57, a1, 39 o9>A2 rnd=3 sat=2
  A2: extr r57, a1, 39 d9>A0 rnd=3 sat=2
  A1: extr r58, a2, 39 o10>A3 rnd=0 sat=1
  A3: extr r58, a2, 39 d10>A1 rnd=0 sat=1 }
{ A2: extr r59, a2, 39 o11>A0 rnd=1 sat=0
  A0: extr r59, a2, 39 d11>A2 rnd=1 sat=0 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: extr r20, a2, 39 o12>A3 rnd=1 sat=3
  A3: extr r20, a2, 39 d12>A0 rnd=1 sat=3
  A2: extr r21, a2, 39 o13>A1 rnd=2 sat=2
  A1: extr r21, a2, 39 d13>A2 rnd=2 sat=2 }
{ A1: extr r22, a2, 39 o14>A0 rnd=3 sat=1
  A0: extr r22, a2, 39 d14>A1 rnd=3 sat=1
  A3: extr r23, a3, 39 o15>A2 rnd=0 sat=0
  A2: extr r23, a3, 39 d15>A3 rnd=0 sat=0 }
{ A0: extr r24, a3, 39 o0>A1 rnd=0 sat=3
  A1: extr r24, a3, 39 d0>A0 rnd=0 sat=3
  A2: extr r25, a3, 39 o1>A3 rnd=1 sat=2
  A3: extr r25, a3, 39 d1>A2 rnd=1 sat=2 }
{ A1: extr r26, a3, 39 o2>A2 rnd=2 sat=1
  A2: extr r26, a3, 39 d2>A1 rnd=2 sat=1
  A3: extr r27, a3, 39 o3>A0 rnd=3 sat=0
  A0: extr r27, a3, 39 d3>A3 rnd=3 sat=0 }
{ A0: extr r28, a3, 39 o4>A2 rnd=3 sat=3
  A2: extr r28, a3, 39 d4>A0 rnd=3 sat=3 }
{ A2: extr r29, a0, 40 o5>A0 rnd=0 sat=2
  A0: extr r29, a0, 40 d5>A2 rnd=0 sat=2
  A3: extr r30, a0, 40 o6>A1 rnd=1 sat=1
  A1: extr r30, a0, 40 d6>A3 rnd=1 sat=1 }
{ A0: extr r31, a0, 40 o7>A3 rnd=2 sat=0
  A3: extr r31, a0, 40 d7>A0 rnd=2 sat=0
  A2: extr r32, a0, 40 o8>A1 rnd=2 sat=3
  A1: extr r32, a0, 40 d8>A2 rnd=2 sat=3 }
{ A1: extr r33, a0, 40 o9>A0 rnd=3 sat=2
  A0: extr r33, a0, 40 d9>A1 rnd=3 sat=2
  A3: extr r34, a1, 40 o10>A2 rnd=0 sat=1
  A2: extr r34, a1, 40 d10>A3 rnd=0 sat=1 }
{ A0: extr r35, a1, 40 o11>A1 rnd=1 sat=0
  A1: extr r35, a1, 40 d11>A0 rnd=1 sat=0
  A2: extr r36, a1, 40 o12>A3 rnd=1 sat=3
  A3: extr r36, a1, 40 d12>A2 rnd=1 sat=3 }
{ A1: extr r37, a1, 40 o13>A2 rnd=2 sat=2
  A2: extr r37, a1, 40 d13>A1 rnd=2 sat=2
  A3: extr r38, a1, 40 o14>A0 rnd=3 sat=1
  A0: extr r38, a1, 40 d14>A3 rnd=3 sat=1 }
{ A0: extr r39, a2, 40 o15>A2 rnd=0 sat=0
  A2: extr r39, a2, 40 d15>A0 rnd=0 sat=0
  A1: extr r40, a2, 40 o0>A3 rnd=0 sat=3
  A3: extr r40, a2, 40 d0>A1 rnd=0 sat=3 }
{ A2: extr r41, a2, 40 o1>A0 rnd=1 sat=2
  A0: extr r41, a2, 40 d1>A2 rnd=1 sat=2
  A3: extr r42, a2, 40 o2>A1 rnd=2 sat=1
  A1: extr r42, a2, 40 d2>A3 rnd=2 sat=1 }
{ A0: extr r43, a2, 40 o3>A3 rnd=3 sat=0
  A3: extr r43, a2, 40 d3>A0 rnd=3 sat=0
  A2: extr r44, a2, 40 o4>A1 rnd=3 sat=3
  A1: extr r44, a2, 40 d4>A2 rnd=3 sat=3 }
{ A1: extr r45, a3, 40 o5>A0 rnd=0 sat=2
  A0: extr r45, a3, 40 d5>A1 rnd=0 sat=2
  A3: extr r46, a3, 40 o6>A2 rnd=1 sat=1
  A2: extr r46, a3, 40 d6>A3 rnd=1 sat=1 }
{ A0: extr r47, a3, 40 o7>A1 rnd=2 sat=0
  A1: extr r47, a3, 40 d7>A0 rnd=2 sat=0
  A2: extr r48, a3, 40 o8>A3 rnd=2 sat=3
  A3: extr r48, a3, 40 d8>A2 rnd=2 sat=3 }
{ A1: extr r49, a3, 40 o9>A2 rnd=3 sat=2
  A2: extr r49, a3, 40 d9>A1 rnd=3 sat=2 }
{ A0: extr r50, a0, 63 o10>A2 rnd=0 sat=0
  A2: extr r50, a0, 63 d10>A0 rnd=0 sat=0
  A1: extr r51, a0, 63 o11>A3 rnd=0 sat=3
  A3: extr r51, a0, 63 d11>A1 rnd=0 sat=3 }
{ A2: extr r52, a0, 63 o12>A0 rnd=1 sat=2
  A0: extr r52, a0, 63 d12>A2 rnd=1 sat=2
  A3: extr r53, a0, 63 o13>A1 rnd=2 sat=1
  A1: extr r53, a0, 63 d13>A3 rnd=2 sat=1 }
{ A0: extr r54, a0, 63 o14>A3 rnd=3 sat=0
  A3: extr r54, a0, 63 d14>A0 rnd=3 sat=0
  A2: extr r55, a0, 63 o15>A1 rnd=3 sat=3
  A1: extr r55, a0, 63 d15>A2 rnd=3 sat=3 }
{ A1: extr r56, a1, 63 o0>A0 rnd=0 sat=2
  A0: extr r56, a1, 63 d0>A1 rnd=0 sat=2
  A3: extr r57, a1, 63 o1>A2 rnd=1 sat=1
  A2: extr r57, a1, 63 d1>A3 rnd=1 sat=1 }
{ A0: extr r58, a1, 63 o2>A1 rnd=2 sat=0
  A1: extr r58, a1, 63 d2>A0 rnd=2 sat=0
  A2: extr r59, a1, 63 o3>A3 rnd=2 sat=3
  A3: extr r59, a1, 63 d3>A2 rnd=2 sat=3 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A1: extr r20, a1, 63 o4>A2 rnd=3 sat=2
  A2: extr r20, a1, 63 d4>A1 rnd=3 sat=2
  A3: extr r21, a2, 63 o5>A0 rnd=0 sat=1
  A0: extr r21, a2, 63 d5>A3 rnd=0 sat=1 }
{ A0: extr r22, a2, 63 o6>A2 rnd=1 sat=0
  A2: extr r22, a2, 63 d6>A0 rnd=1 sat=0
  A1: extr r23, a2, 63 o7>A3 rnd=1 sat=3
  A3: extr r23, a2, 63 d7>A1 rnd=1 sat=3 }
{ A2: extr r24, a2, 63 o8>A0 rnd=2 sat=2
  A0: extr r24, a2, 63 d8>A2 rnd=2 sat=2
  A3: extr r25, a2, 63 o9>A1 rnd=3 sat=1
  A1: extr r25, a2, 63 d9>A3 rnd=3 sat=1 }
{ A0: extr r26, a3, 63 o10>A3 rnd=0 sat=0
  A3: extr r26, a3, 63 d10>A0 rnd=0 sat=0
  A2: extr r27, a3, 63 o11>A1 rnd=0 sat=3
  A1: extr r27, a3, 63 d11>A2 rnd=0 sat=3 }
{ A1: extr r28, a3, 63 o12>A0 rnd=1 sat=2
  A0: extr r28, a3, 63 d12>A1 rnd=1 sat=2
  A3: extr r29, a3, 63 o13>A2 rnd=2 sat=1
  A2: extr r29, a3, 63 d13>A3 rnd=2 sat=1 }
{ A0: extr r30, a3, 63 o14>A1 rnd=3 sat=0
  A1: extr r30, a3, 63 d14>A0 rnd=3 sat=0
  A2: extr r31, a3, 63 o15>A3 rnd=3 sat=3
  A3: extr r31, a3, 63 d15>A2 rnd=3 sat=3 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  B: halt

.org TABLE
.word 0x00000000, 0x00000001
.word 0xffffffff, 0x7fffffff
.word 0x80000000, 0x12345678
.word 0x80007fff, 0x7fff8000
.word 0xffff0001, 0x0000001f
.word 0x00000021, 0x0001000f
.word 0x4000c000, 0x00008000
.word 0xdeadbeef, 0x00000010
