.equ OUT, 0x20000
.equ TABLE, 0x21000

; OPERANDS
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0+=16 | L1: ld.d r4, p0, 8
  L0: ld.d r6, p0+=16 | L1: ld.d r8, p0, 8
  L0: ld.d r10, p0+=16 | L1: ld.d r12, p0, 8
  L0: ld.d r14, p0+=16 | L1: ld.d r16, p0, 8

; 32-BIT SHIFTS
{ A0: sll r20, r7, r2 o0>A1
  A1: sll r20, r7, r2 d0>A0
  A2: sll r21, r7, r3 o1>A3
  A3: sll r21, r7, r3 d1>A2 }
{ A1: sll r22, r7, r11 o2>A2
  A2: sll r22, r7, r11 d2>A1
  A3: sll r23, r7, r12 o3>A0
  A0: sll r23, r7, r12 d3>A3 }
{ A0: sll r24, r7, r13 o4>A2
  A2: sll r24, r7, r13 d4>A0
  A1: sll r25, r7, r17 o5>A3
  A3: sll r25, r7, r17 d5>A1 }
{ A2: sll r26, r6, r2 o6>A0
  A0: sll r26, r6, r2 d6>A2
  A3: sll r27, r6, r3 o7>A1
  A1: sll r27, r6, r3 d7>A3 }
{ A0: sll r28, r6, r11 o8>A3
  A3: sll r28, r6, r11 d8>A0
  A2: sll r29, r6, r12 o9>A1
  A1: sll r29, r6, r12 d9>A2 }
{ A1: sll r30, r6, r13 o10>A0
  A0: sll r30, r6, r13 d10>A1
  A3: sll r31, r6, r17 o11>A2
  A2: sll r31, r6, r17 d11>A3 }
{ A0: sll r32, r8, r2 o12>A1
  A1: sll r32, r8, r2 d12>A0
  A2: sll r33, r8, r3 o13>A3
  A3: sll r33, r8, r3 d13>A2 }
{ A1: sll r34, r8, r11 o14>A2
  A2: sll r34, r8, r11 d14>A1
  A3: sll r35, r8, r12 o15>A0
  A0: sll r35, r8, r12 d15>A3 }
{ A0: sll r36, r8, r13 o0>A2
  A2: sll r36, r8, r13 d0>A0
  A1: sll r37, r8, r17 o1>A3
  A3: sll r37, r8, r17 d1>A1 }
{ A2: srl r38, r7, r2 o2>A0
  A0: srl r38, r7, r2 d2>A2
  A3: srl r39, r7, r3 o3>A1
  A1: srl r39, r7, r3 d3>A3 }
{ A0: srl r40, r7, r11 o4>A3
  A3: srl r40, r7, r11 d4>A0
  A2: srl r41, r7, r12 o5>A1
  A1: srl r41, r7, r12 d5>A2 }
{ A1: srl r42, r7, r13 o6>A0
  A0: srl r42, r7, r13 d6>A1
  A3: srl r43, r7, r17 o7>A2
  A2: srl r43, r7, r17 d7>A3 }
{ A0: srl r44, r6, r2 o8>A1
  A1: srl r44, r6, r2 d8>A0
  A2: srl r45, r6, r3 o9>A3
  A3: srl r45, r6, r3 d9>A2 }
{ A1: srl r46, r6, r11 o10>A2
  A2: srl r46, r6, r11 d10>A1
  A3: srl r47, r6, r12 o11>A0
  A0: srl r47, r6, r12 d11>A3 }
{ A0: srl r48, r6, r13 o12>A2
  A2: srl r48, r6, r13 d12>A0
  A1: srl r49, r6, r17 o13>A3
  A3: srl r49, r6, r17 d13>A1 }
{ A2: srl r50, r8, r2 o14>A0
  A0: srl r50, r8, r2 d14>A2
  A3: srl r51, r8, r3 o15>A1
  A1: srl r51, r8, r3 d15>A3 }
{ A0: srl r52, r8, r11 o0>A3
  A3: srl r52, r8, r11 d0>A0
  A2: srl r53, r8, r12 o1>A1
  A1: srl r53, r8, r12 d1>A2 }
{ A1: srl r54, r8, r13 o2>A0
  A0: srl r54, r8, r13 d2>A1
  A3: srl r55, r8, r17 o3>A2
  A2: srl r55, r8, r17 d3>A3 }
{ A0: sra r56, r7, r2 o4>A1
  A1: sra r56, r7, r2 d4>A0
  A2: sra r57, r7, r3 o5>A3
  A3: sra r57, r7, r3 d5>A2 }
{ A1: sra r58, r7, r11 o6>A2
  A2: sra r58, r7, r11 d6>A1
  A3: sra r59, r7, r12 o7>A0
  A0: sra r59, r7, r12 d7>A3 }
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
{ A0: sra r20, r7, r13 o8>A2
  A2: sra r20, r7, r13 d8>A0
  A1: sra r21, r7, r17 o9>A3
  A3: sra r21, r7, r17 d9>A1 }
{ A2: sra r22, r6, r2 o10>A0
  A0: sra r22, r6, r2 d10>A2
  A3: sra r23, r6, r3 o11>A1
  A1: sra r23, r6, r3 d11>A3 }
{ A0: sra r24, r6, r11 o12>A3
  A3: sra r24, r6, r11 d12>A0
  A2: sra r25, r6, r12 o13>A1
  A1: sra r25, r6, r12 d13>A2 }
{ A1: sra r26, r6, r13 o14>A0
  A0: sra r26, r6, r13 d14>A1
  A3: sra r27, r6, r17 o15>A2
  A2: sra r27, r6, r17 d15>A3 }
{ A0: sra r28, r8, r2 o0>A1
  A1: sra r28, r8, r2 d0>A0
  A2: sra r29, r8, r3 o1>A3
  A3: sra r29, r8, r3 d1>A2 }
{ A1: sra r30, r8, r11 o2>A2
  A2: sra r30, r8, r11 d2>A1
  A3: sra r31, r8, r12 o3>A0
  A0: sra r31, r8, r12 d3>A3 }
{ A0: sra r32, r8, r13 o4>A2
  A2: sra r32, r8, r13 d4>A0
  A1: sra r33, r8, r17 o5>A3
  A3: sra r33, r8, r17 d5>A1 }
{ A2: ror r34, r7, r2 o6>A0
  A0: ror r34, r7, r2 d6>A2
  A3: ror r35, r7, r3 o7>A1
  A1: ror r35, r7, r3 d7>A3 }
{ A0: ror r36, r7, r11 o8>A3
  A3: ror r36, r7, r11 d8>A0
  A2: ror r37, r7, r12 o9>A1
  A1: ror r37, r7, r12 d9>A2 }
{ A1: ror r38, r7, r13 o10>A0
  A0: ror r38, r7, r13 d10>A1
  A3: ror r39, r7, r17 o11>A2
  A2: ror r39, r7, r17 d11>A3 }
{ A0: ror r40, r6, r2 o12>A1
  A1: ror r40, r6, r2 d12>A0
  A2: ror r41, r6, r3 o13>A3
  A3: ror r41, r6, r3 d13>A2 }
{ A1: ror r42, r6, r11 o14>A2
  A2: ror r42, r6, r11 d14>A1
  A3: ror r43, r6, r12 o15>A0
  A0: ror r43, r6, r12 d15>A3 }
{ A0: ror r44, r6, r13 o0>A2
  A2: ror r44, r6, r13 d0>A0
  A1: ror r45, r6, r17 o1>A3
  A3: ror r45, r6, r17 d1>A1 }
{ A2: ror r46, r8, r2 o2>A0
  A0: ror r46, r8, r2 d2>A2
  A3: ror r47, r8, r3 o3>A1
  A1: ror r47, r8, r3 d3>A3 }
{ A0: ror r48, r8, r11 o4>A3
  A3: ror r48, r8, r11 d4>A0
  A2: ror r49, r8, r12 o5>A1
  A1: ror r49, r8, r12 d5>A2 }
{ A1: ror r50, r8, r13 o6>A0
  A0: ror r50, r8, r13 d6>A1
  A3: ror r51, r8, r17 o7>A2
  A2: ror r51, r8, r17 d7>A3 }
{ A0: slls r52, r7, r2 o8>A1
  A1: slls r52, r7, r2 d8>A0
  A2: slls r53, r7, r3 o9>A3
  A3: slls r53, r7, r3 d9>A2 }
{ A1: slls r54, r7, r11 o10>A2
  A2: slls r54, r7, r11 d10>A1
  A3: slls r55, r7, r12 o11>A0
  A0: slls r55, r7, r12 d11>A3 }
{ A0: slls r56, r7, r13 o12>A2
  A2: slls r56, r7, r13 d12>A0
  A1: slls r57, r7, r17 o13>A3
  A3: slls r57, r7, r17 d13>A1 }
{ A2: slls r58, r6, r2 o14>A0
  A0: slls r58, r6, r2 d14>A2
  A3: slls r59, r6, r3 o15>A1
  A1: slls r59, r6, r3 d15>A3 }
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
{ A0: slls r20, r6, r11 o0>A3
  A3: slls r20, r6, r11 d0>A0
  A2: slls r21, r6, r12 o1>A1
  A1: slls r21, r6, r12 d1>A2 }
{ A1: slls r22, r6, r13 o2>A0
  A0: slls r22, r6, r13 d2>A1
  A3: slls r23, r6, r17 o3>A2
  A2: slls r23, r6, r17 d3>A3 }
{ A0: slls r24, r8, r2 o4>A1
  A1: slls r24, r8, r2 d4>A0
  A2: slls r25, r8, r3 o5>A3
  A3: slls r25, r8, r3 d5>A2 }
{ A1: slls r26, r8, r11 o6>A2
  A2: slls r26, r8, r11 d6>A1
  A3: slls r27, r8, r12 o7>A0
  A0: slls r27, r8, r12 d7>A3 }
{ A0: slls r28, r8, r13 o8>A2
  A2: slls r28, r8, r13 d8>A0
  A1: slls r29, r8, r17 o9>A3
  A3: slls r29, r8, r17 d9>A1 }
{ A2: slls r30, r3, r11 o10>A0
  A0: slls r30, r3, r11 d10>A2
  A3: slls r31, r3, r17 o11>A1
  A1: slls r31, r3, r17 d11>A3 }
{ A0: slls r32, r3, r2 o12>A3
  A3: slls r32, r3, r2 d12>A0
  A2: slls r33, r4, r11 o13>A1
  A1: slls r33, r4, r11 d13>A2 }
{ A1: slls r34, r4, r17 o14>A0
  A0: slls r34, r4, r17 d14>A1
  A3: slls r35, r4, r2 o15>A2
  A2: slls r35, r4, r2 d15>A3 }
{ A0: slls r36, r5, r11 o0>A1
  A1: slls r36, r5, r11 d0>A0
  A2: slls r37, r5, r17 o1>A3
  A3: slls r37, r5, r17 d1>A2 }
{ A1: slls r38, r5, r2 o2>A2
  A2: slls r38, r5, r2 d2>A1
  A3: slls r39, r2, r11 o3>A0
  A0: slls r39, r2, r11 d3>A3 }
{ A0: slls r40, r2, r17 o4>A2
  A2: slls r40, r2, r17 d4>A0
  A1: slls r41, r2, r2 o5>A3
  A3: slls r41, r2, r2 d5>A1 }
{ A2: slls r42, r15, r11 o6>A0
  A0: slls r42, r15, r11 d6>A2
  A3: slls r43, r15, r17 o7>A1
  A1: slls r43, r15, r17 d7>A3 }
{ A0: slls r44, r15, r2 o8>A3
  A3: slls r44, r15, r2 d8>A0 }

; LANE SHIFTS
{ A1: sll2 r45, r8, r2 o9>A0
  A0: sll2 r45, r8, r2 d9>A1
  A3: sll2 r46, r8, r3 o10>A2
  A2: sll2 r46, r8, r3 d10>A3 }
{ A0: sll2 r47, r8, r13 o11>A1
  A1: sll2 r47, r8, r13 d11>A0
  A2: sll2 r48, r8, r17 o12>A3
  A3: sll2 r48, r8, r17 d12>A2 }
{ A1: sll2 r49, r8, r11 o13>A2
  A2: sll2 r49, r8, r11 d13>A1
  A3: sll2 r50, r9, r2 o14>A0
  A0: sll2 r50, r9, r2 d14>A3 }
{ A0: sll2 r51, r9, r3 o15>A2
  A2: sll2 r51, r9, r3 d15>A0
  A1: sll2 r52, r9, r13 o0>A3
  A3: sll2 r52, r9, r13 d0>A1 }
{ A2: sll2 r53, r9, r17 o1>A0
  A0: sll2 r53, r9, r17 d1>A2
  A3: sll2 r54, r9, r11 o2>A1
  A1: sll2 r54, r9, r11 d2>A3 }
{ A0: sll2 r55, r10, r2 o3>A3
  A3: sll2 r55, r10, r2 d3>A0
  A2: sll2 r56, r10, r3 o4>A1
  A1: sll2 r56, r10, r3 d4>A2 }
{ A1: sll2 r57, r10, r13 o5>A0
  A0: sll2 r57, r10, r13 d5>A1
  A3: sll2 r58, r10, r17 o6>A2
  A2: sll2 r58, r10, r17 d6>A3 }
{ A0: sll2 r59, r10, r11 o7>A1
  A1: sll2 r59, r10, r11 d7>A0 }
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
{ A1: sll2 r20, r14, r2 o8>A2
  A2: sll2 r20, r14, r2 d8>A1
  A3: sll2 r21, r14, r3 o9>A0
  A0: sll2 r21, r14, r3 d9>A3 }
{ A0: sll2 r22, r14, r13 o10>A2
  A2: sll2 r22, r14, r13 d10>A0
  A1: sll2 r23, r14, r17 o11>A3
  A3: sll2 r23, r14, r17 d11>A1 }
{ A2: sll2 r24, r14, r11 o12>A0
  A0: sll2 r24, r14, r11 d12>A2 }
{ A0: srl2 r25, r8, r2 o13>A3
  A3: srl2 r25, r8, r2 d13>A0
  A2: srl2 r26, r8, r3 o14>A1
  A1: srl2 r26, r8, r3 d14>A2 }
{ A1: srl2 r27, r8, r13 o15>A0
  A0: srl2 r27, r8, r13 d15>A1
  A3: srl2 r28, r8, r17 o0>A2
  A2: srl2 r28, r8, r17 d0>A3 }
{ A0: srl2 r29, r8, r11 o1>A1
  A1: srl2 r29, r8, r11 d1>A0
  A2: srl2 r30, r9, r2 o2>A3
  A3: srl2 r30, r9, r2 d2>A2 }
{ A1: srl2 r31, r9, r3 o3>A2
  A2: srl2 r31, r9, r3 d3>A1
  A3: srl2 r32, r9, r13 o4>A0
  A0: srl2 r32, r9, r13 d4>A3 }
{ A0: srl2 r33, r9, r17 o5>A2
  A2: srl2 r33, r9, r17 d5>A0
  A1: srl2 r34, r9, r11 o6>A3
  A3: srl2 r34, r9, r11 d6>A1 }
{ A2: srl2 r35, r10, r2 o7>A0
  A0: srl2 r35, r10, r2 d7>A2
  A3: srl2 r36, r10, r3 o8>A1
  A1: srl2 r36, r10, r3 d8>A3 }
{ A0: srl2 r37, r10, r13 o9>A3
  A3: srl2 r37, r10, r13 d9>A0
  A2: srl2 r38, r10, r17 o10>A1
  A1: srl2 r38, r10, r17 d10>A2 }
{ A1: srl2 r39, r10, r11 o11>A0
  A0: srl2 r39, r10, r11 d11>A1
  A3: srl2 r40, r14, r2 o12>A2
  A2: srl2 r40, r14, r2 d12>A3 }
{ A0: srl2 r41, r14, r3 o13>A1
  A1: srl2 r41, r14, r3 d13>A0
  A2: srl2 r42, r14, r13 o14>A3
  A3: srl2 r42, r14, r13 d14>A2 }
{ A1: srl2 r43, r14, r17 o15>A2
  A2: srl2 r43, r14, r17 d15>A1
  A3: srl2 r44, r14, r11 o0>A0
  A0: srl2 r44, r14, r11 d0>A3 }
{ A0: sra2 r45, r8, r2 o1>A2
  A2: sra2 r45, r8, r2 d1>A0
  A1: sra2 r46, r8, r3 o2>A3
  A3: sra2 r46, r8, r3 d2>A1 }
{ A2: sra2 r47, r8, r13 o3>A0
  A0: sra2 r47, r8, r13 d3>A2
  A3: sra2 r48, r8, r17 o4>A1
  A1: sra2 r48, r8, r17 d4>A3 }
{ A0: sra2 r49, r8, r11 o5>A3
  A3: sra2 r49, r8, r11 d5>A0
  A2: sra2 r50, r9, r2 o6>A1
  A1: sra2 r50, r9, r2 d6>A2 }
{ A1: sra2 r51, r9, r3 o7>A0
  A0: sra2 r51, r9, r3 d7>A1
  A3: sra2 r52, r9, r13 o8>A2
  A2: sra2 r52, r9, r13 d8>A3 }
{ A0: sra2 r53, r9, r17 o9>A1
  A1: sra2 r53, r9, r17 d9>A0
  A2: sra2 r54, r9, r11 o10>A3
  A3: sra2 r54, r9, r11 d10>A2 }
{ A1: sra2 r55, r10, r2 o11>A2
  A2: sra2 r55, r10, r2 d11>A1
  A3: sra2 r56, r10, r3 o12>A0
  A0: sra2 r56, r10, r3 d12>A3 }
{ A0: sra2 r57, r10, r13 o13>A2
  A2: sra2 r57, r10, r13 d13>A0
  A1: sra2 r58, r10, r17 o14>A3
  A3: sra2 r58, r10, r17 d14>A1 }
{ A2: sra2 r59, r10, r11 o15>A0
  A0: sra2 r59, r10, r11 d15>A2 }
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
{ A0: sra2 r20, r14, r2 o0>A3
  A3: sra2 r20, r14, r2 d0>A0
  A2: sra2 r21, r14, r3 o1>A1
  A1: sra2 r21, r14, r3 d1>A2 }
{ A1: sra2 r22, r14, r13 o2>A0
  A0: sra2 r22, r14, r13 d2>A1
  A3: sra2 r23, r14, r17 o3>A2
  A2: sra2 r23, r14, r17 d3>A3 }
{ A0: sra2 r24, r14, r11 o4>A1
  A1: sra2 r24, r14, r11 d4>A0 }
{ A1: slls2 r25, r8, r2 o5>A2
  A2: slls2 r25, r8, r2 d5>A1
  A3: slls2 r26, r8, r3 o6>A0
  A0: slls2 r26, r8, r3 d6>A3 }
{ A0: slls2 r27, r8, r13 o7>A2
  A2: slls2 r27, r8, r13 d7>A0
  A1: slls2 r28, r8, r17 o8>A3
  A3: slls2 r28, r8, r17 d8>A1 }
{ A2: slls2 r29, r8, r11 o9>A0
  A0: slls2 r29, r8, r11 d9>A2
  A3: slls2 r30, r9, r2 o10>A1
  A1: slls2 r30, r9, r2 d10>A3 }
{ A0: slls2 r31, r9, r3 o11>A3
  A3: slls2 r31, r9, r3 d11>A0
  A2: slls2 r32, r9, r13 o12>A1
  A1: slls2 r32, r9, r13 d12>A2 }
{ A1: slls2 r33, r9, r17 o13>A0
  A0: slls2 r33, r9, r17 d13>A1
  A3: slls2 r34, r9, r11 o14>A2
  A2: slls2 r34, r9, r11 d14>A3 }
{ A0: slls2 r35, r10, r2 o15>A1
  A1: slls2 r35, r10, r2 d15>A0
  A2: slls2 r36, r10, r3 o0>A3
  A3: slls2 r36, r10, r3 d0>A2 }
{ A1: slls2 r37, r10, r13 o1>A2
  A2: slls2 r37, r10, r13 d1>A1
  A3: slls2 r38, r10, r17 o2>A0
  A0: slls2 r38, r10, r17 d2>A3 }
{ A0: slls2 r39, r10, r11 o3>A2
  A2: slls2 r39, r10, r11 d3>A0
  A1: slls2 r40, r14, r2 o4>A3
  A3: slls2 r40, r14, r2 d4>A1 }
{ A2: slls2 r41, r14, r3 o5>A0
  A0: slls2 r41, r14, r3 d5>A2
  A3: slls2 r42, r14, r13 o6>A1
  A1: slls2 r42, r14, r13 d6>A3 }
{ A0: slls2 r43, r14, r17 o7>A3
  A3: slls2 r43, r14, r17 d7>A0
  A2: slls2 r44, r14, r11 o8>A1
  A1: slls2 r44, r14, r11 d8>A2 }

; IMMEDIATE AMOUNTS
{ A1: sll r45, r16, 4 o9>A0
  A0: sll r45, r16, 4 d9>A1
  A3: sll r46, r16, 31 o10>A2
  A2: sll r46, r16, 31 d10>A3 }
{ A0: sll r47, r16, -1 o11>A1
  A1: sll r47, r16, -1 d11>A0
  A2: srl r48, r16, 4 o12>A3
  A3: srl r48, r16, 4 d12>A2 }
{ A1: srl r49, r16, 31 o13>A2
  A2: srl r49, r16, 31 d13>A1
  A3: srl r50, r16, -1 o14>A0
  A0: srl r50, r16, -1 d14>A3 }
{ A0: sra r51, r16, 4 o15>A2
  A2: sra r51, r16, 4 d15>A0
  A1: sra r52, r16, 31 o0>A3
  A3: sra r52, r16, 31 d0>A1 }
{ A2: sra r53, r16, -1 o1>A0
  A0: sra r53, r16, -1 d1>A2
  A3: ror r54, r16, 4 o2>A1
  A1: ror r54, r16, 4 d2>A3 }
{ A0: ror r55, r16, 31 o3>A3
  A3: ror r55, r16, 31 d3>A0
  A2: ror r56, r16, -1 o4>A1
  A1: ror r56, r16, -1 d4>A2 }
{ A1: slls r57, r16, 4 o5>A0
  A0: slls r57, r16, 4 d5>A1
  A3: slls r58, r16, 31 o6>A2
  A2: slls r58, r16, 31 d6>A3 }
{ A0: slls r59, r16, -1 o7>A1
  A1: slls r59, r16, -1 d7>A0 }

; LEADING BIT COUNTS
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
{ A1: cls r20, r2 o8>A2
  A2: cls r20, r2 d8>A1
  A3: cls r21, r3 o9>A0
  A0: cls r21, r3 d9>A3 }
{ A0: cls r22, r4 o10>A2
  A2: cls r22, r4 d10>A0
  A1: cls r23, r5 o11>A3
  A3: cls r23, r5 d11>A1 }
{ A2: cls r24, r6 o12>A0
  A0: cls r24, r6 d12>A2
  A3: cls r25, r7 o13>A1
  A1: cls r25, r7 d13>A3 }
{ A0: cls r26, r10 o14>A3
  A3: cls r26, r10 d14>A0
  A2: cls r27, r15 o15>A1
  A1: cls r27, r15 d15>A2 }
{ A1: clz r28, r2 o0>A0
  A0: clz r28, r2 d0>A1
  A3: clz r29, r3 o1>A2
  A2: clz r29, r3 d1>A3 }
{ A0: clz r30, r4 o2>A1
  A1: clz r30, r4 d2>A0
  A2: clz r31, r5 o3>A3
  A3: clz r31, r5 d3>A2 }
{ A1: clz r32, r6 o4>A2
  A2: clz r32, r6 d4>A1
  A3: clz r33, r7 o5>A0
  A0: clz r33, r7 d5>A3 }
{ A0: clz r34, r10 o6>A2
  A2: clz r34, r10 d6>A0
  A1: clz r35, r15 o7>A3
  A3: clz r35, r15 d7>A1 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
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
