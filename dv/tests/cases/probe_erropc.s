.equ OUT, 0x20000
.equ TABLE, 0x21000
.equ EXT, 0x80000000

; SETUP, A0 ALU MARKED BEFORE ITS FIRST USE
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: pseti p1, EXT | L1: pseti p2, TABLE+0x40
  L0: pseti p3, TABLE+0x80
{ A1: add r9, r0, 1 o0>A2 | A2: add r9, r0, 1 d0>A1 }
  B: csrw faultvec, r9

; SAME-BUNDLE A0/A1, NO HOLD, CONSUMER GAP 0
{ A0: add r10, r2, r3 o1>A1 | A1: add r10, r2, r3 d1>A0 }
{ A2: xor r11, r10, r4 o2>A3 | A3: xor r11, r10, r4 d2>A2 }
  L0: st.w r10, p7+=4
  L0: st.w r11, p7+=4

; SAME-BUNDLE A1/A0, NO HOLD, CONSUMER GAP 0
{ A1: add r12, r2, r3 o3>A0 | A0: add r12, r2, r3 d3>A1 }
{ A2: xor r13, r12, r4 o4>A3 | A3: xor r13, r12, r4 d4>A2 }
  L0: st.w r12, p7+=4
  L0: st.w r13, p7+=4

; SPLIT ORIGINAL ON A0, NO HOLD, DUPLICATE GAP 0
  A0: sub r14, r4, r2 o5>A3
  A3: sub r14, r4, r2 d5>A0
{ A1: or r15, r14, r5 o6>A2 | A2: or r15, r14, r5 d6>A1 }
  L0: st.w r14, p7+=4
  L0: st.w r15, p7+=4

; SPLIT DUPLICATE ON A0, NO HOLD, CONSUMER GAP 0
  A1: add r16, r5, r3 o7>A0
  A0: add r16, r5, r3 d7>A1
{ A2: sub r17, r16, r2 o8>A3 | A3: sub r17, r16, r2 d8>A2 }
  L0: st.w r16, p7+=4
  L0: st.w r17, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, NO HOLD, GAP 0
{ A0: add r18, r0, 0 o9>A2 | A2: add r18, r0, 0 d9>A0 }
  L0: st.w r18, p7+=4
  B: br.nez r18, skip_none_0
{ A1: add r19, r0, 7 o10>A3 | A3: add r19, r0, 7 d10>A1 }
  L0: st.w r19, p7+=4
skip_none_0:

; SAME-BUNDLE A0/A1, NO HOLD, CONSUMER GAP 1
{ A0: add r20, r2, r3 o11>A1 | A1: add r20, r2, r3 d11>A0 }
  B: bnop
{ A2: xor r21, r20, r4 o12>A3 | A3: xor r21, r20, r4 d12>A2 }
  L0: st.w r20, p7+=4
  L0: st.w r21, p7+=4

; SAME-BUNDLE A1/A0, NO HOLD, CONSUMER GAP 1
{ A1: add r22, r2, r3 o13>A0 | A0: add r22, r2, r3 d13>A1 }
  B: bnop
{ A2: xor r23, r22, r4 o14>A3 | A3: xor r23, r22, r4 d14>A2 }
  L0: st.w r22, p7+=4
  L0: st.w r23, p7+=4

; SPLIT ORIGINAL ON A0, NO HOLD, DUPLICATE GAP 1
  A0: sub r24, r4, r2 o15>A3
  B: bnop
  A3: sub r24, r4, r2 d15>A0
{ A1: or r25, r24, r5 o0>A2 | A2: or r25, r24, r5 d0>A1 }
  L0: st.w r24, p7+=4
  L0: st.w r25, p7+=4

; SPLIT DUPLICATE ON A0, NO HOLD, CONSUMER GAP 1
  A1: add r26, r5, r3 o1>A0
  A0: add r26, r5, r3 d1>A1
  B: bnop
{ A2: sub r27, r26, r2 o2>A3 | A3: sub r27, r26, r2 d2>A2 }
  L0: st.w r26, p7+=4
  L0: st.w r27, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, NO HOLD, GAP 1
{ A0: add r28, r0, 0 o3>A2 | A2: add r28, r0, 0 d3>A0 }
  B: bnop
  L0: st.w r28, p7+=4
  B: br.nez r28, skip_none_1
{ A1: add r29, r0, 7 o4>A3 | A3: add r29, r0, 7 d4>A1 }
  L0: st.w r29, p7+=4
skip_none_1:

; SAME-BUNDLE A0/A1, NO HOLD, CONSUMER GAP 2
{ A0: add r30, r2, r3 o5>A1 | A1: add r30, r2, r3 d5>A0 }
  B: bnop
  B: bnop
{ A2: xor r31, r30, r4 o6>A3 | A3: xor r31, r30, r4 d6>A2 }
  L0: st.w r30, p7+=4
  L0: st.w r31, p7+=4

; SAME-BUNDLE A1/A0, NO HOLD, CONSUMER GAP 2
{ A1: add r32, r2, r3 o7>A0 | A0: add r32, r2, r3 d7>A1 }
  B: bnop
  B: bnop
{ A2: xor r33, r32, r4 o8>A3 | A3: xor r33, r32, r4 d8>A2 }
  L0: st.w r32, p7+=4
  L0: st.w r33, p7+=4

; SPLIT ORIGINAL ON A0, NO HOLD, DUPLICATE GAP 2
  A0: sub r34, r4, r2 o9>A3
  B: bnop
  B: bnop
  A3: sub r34, r4, r2 d9>A0
{ A1: or r35, r34, r5 o10>A2 | A2: or r35, r34, r5 d10>A1 }
  L0: st.w r34, p7+=4
  L0: st.w r35, p7+=4

; SPLIT DUPLICATE ON A0, NO HOLD, CONSUMER GAP 2
  A1: add r36, r5, r3 o11>A0
  A0: add r36, r5, r3 d11>A1
  B: bnop
  B: bnop
{ A2: sub r37, r36, r2 o12>A3 | A3: sub r37, r36, r2 d12>A2 }
  L0: st.w r36, p7+=4
  L0: st.w r37, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, NO HOLD, GAP 2
{ A0: add r38, r0, 0 o13>A2 | A2: add r38, r0, 0 d13>A0 }
  B: bnop
  B: bnop
  L0: st.w r38, p7+=4
  B: br.nez r38, skip_none_2
{ A1: add r39, r0, 7 o14>A3 | A3: add r39, r0, 7 d14>A1 }
  L0: st.w r39, p7+=4
skip_none_2:

; SAME-BUNDLE A0/A1, NO HOLD, CONSUMER GAP 3
{ A0: add r40, r2, r3 o15>A1 | A1: add r40, r2, r3 d15>A0 }
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r41, r40, r4 o0>A3 | A3: xor r41, r40, r4 d0>A2 }
  L0: st.w r40, p7+=4
  L0: st.w r41, p7+=4

; SAME-BUNDLE A1/A0, NO HOLD, CONSUMER GAP 3
{ A1: add r42, r2, r3 o1>A0 | A0: add r42, r2, r3 d1>A1 }
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r43, r42, r4 o2>A3 | A3: xor r43, r42, r4 d2>A2 }
  L0: st.w r42, p7+=4
  L0: st.w r43, p7+=4

; SPLIT ORIGINAL ON A0, NO HOLD, DUPLICATE GAP 3
  A0: sub r44, r4, r2 o3>A3
  B: bnop
  B: bnop
  B: bnop
  A3: sub r44, r4, r2 d3>A0
{ A1: or r45, r44, r5 o4>A2 | A2: or r45, r44, r5 d4>A1 }
  L0: st.w r44, p7+=4
  L0: st.w r45, p7+=4

; SPLIT DUPLICATE ON A0, NO HOLD, CONSUMER GAP 3
  A1: add r46, r5, r3 o5>A0
  A0: add r46, r5, r3 d5>A1
  B: bnop
  B: bnop
  B: bnop
{ A2: sub r47, r46, r2 o6>A3 | A3: sub r47, r46, r2 d6>A2 }
  L0: st.w r46, p7+=4
  L0: st.w r47, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, NO HOLD, GAP 3
{ A0: add r48, r0, 0 o7>A2 | A2: add r48, r0, 0 d7>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r48, p7+=4
  B: br.nez r48, skip_none_3
{ A1: add r49, r0, 7 o8>A3 | A3: add r49, r0, 7 d8>A1 }
  L0: st.w r49, p7+=4
skip_none_3:

; SAME-BUNDLE A0/A1, NO HOLD, CONSUMER GAP 4
{ A0: add r50, r2, r3 o9>A1 | A1: add r50, r2, r3 d9>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r51, r50, r4 o10>A3 | A3: xor r51, r50, r4 d10>A2 }
  L0: st.w r50, p7+=4
  L0: st.w r51, p7+=4

; SAME-BUNDLE A1/A0, NO HOLD, CONSUMER GAP 4
{ A1: add r52, r2, r3 o11>A0 | A0: add r52, r2, r3 d11>A1 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r53, r52, r4 o12>A3 | A3: xor r53, r52, r4 d12>A2 }
  L0: st.w r52, p7+=4
  L0: st.w r53, p7+=4

; SPLIT ORIGINAL ON A0, NO HOLD, DUPLICATE GAP 4
  A0: sub r54, r4, r2 o13>A3
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  A3: sub r54, r4, r2 d13>A0
{ A1: or r55, r54, r5 o14>A2 | A2: or r55, r54, r5 d14>A1 }
  L0: st.w r54, p7+=4
  L0: st.w r55, p7+=4

; SPLIT DUPLICATE ON A0, NO HOLD, CONSUMER GAP 4
  A1: add r56, r5, r3 o15>A0
  A0: add r56, r5, r3 d15>A1
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: sub r10, r56, r2 o0>A3 | A3: sub r10, r56, r2 d0>A2 }
  L0: st.w r56, p7+=4
  L0: st.w r10, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, NO HOLD, GAP 4
{ A0: add r11, r0, 0 o1>A2 | A2: add r11, r0, 0 d1>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r11, p7+=4
  B: br.nez r11, skip_none_4
{ A1: add r12, r0, 7 o2>A3 | A3: add r12, r0, 7 d2>A1 }
  L0: st.w r12, p7+=4
skip_none_4:

; SAME-BUNDLE A0/A1, NO HOLD, CONSUMER GAP 5
{ A0: add r13, r2, r3 o3>A1 | A1: add r13, r2, r3 d3>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r14, r13, r4 o4>A3 | A3: xor r14, r13, r4 d4>A2 }
  L0: st.w r13, p7+=4
  L0: st.w r14, p7+=4

; SAME-BUNDLE A1/A0, NO HOLD, CONSUMER GAP 5
{ A1: add r15, r2, r3 o5>A0 | A0: add r15, r2, r3 d5>A1 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r16, r15, r4 o6>A3 | A3: xor r16, r15, r4 d6>A2 }
  L0: st.w r15, p7+=4
  L0: st.w r16, p7+=4

; SPLIT ORIGINAL ON A0, NO HOLD, DUPLICATE GAP 5
  A0: sub r17, r4, r2 o7>A3
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  A3: sub r17, r4, r2 d7>A0
{ A1: or r18, r17, r5 o8>A2 | A2: or r18, r17, r5 d8>A1 }
  L0: st.w r17, p7+=4
  L0: st.w r18, p7+=4

; SPLIT DUPLICATE ON A0, NO HOLD, CONSUMER GAP 5
  A1: add r19, r5, r3 o9>A0
  A0: add r19, r5, r3 d9>A1
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: sub r20, r19, r2 o10>A3 | A3: sub r20, r19, r2 d10>A2 }
  L0: st.w r19, p7+=4
  L0: st.w r20, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, NO HOLD, GAP 5
{ A0: add r21, r0, 0 o11>A2 | A2: add r21, r0, 0 d11>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r21, p7+=4
  B: br.nez r21, skip_none_5
{ A1: add r22, r0, 7 o12>A3 | A3: add r22, r0, 7 d12>A1 }
  L0: st.w r22, p7+=4
skip_none_5:

; SAME-BUNDLE A0/A1, EXTERNAL LOAD, CONSUMER GAP 0
{ A0: add r23, r2, r3 o13>A1 | A1: add r23, r2, r3 d13>A0 }
  L0: ld.w r60, p1, 0
{ A2: xor r24, r23, r4 o14>A3 | A3: xor r24, r23, r4 d14>A2 }
  L0: st.w r23, p7+=4
  L0: st.w r24, p7+=4

; SAME-BUNDLE A1/A0, EXTERNAL LOAD, CONSUMER GAP 0
{ A1: add r25, r2, r3 o15>A0 | A0: add r25, r2, r3 d15>A1 }
  L0: ld.w r60, p1, 0
{ A2: xor r26, r25, r4 o0>A3 | A3: xor r26, r25, r4 d0>A2 }
  L0: st.w r25, p7+=4
  L0: st.w r26, p7+=4

; SPLIT ORIGINAL ON A0, EXTERNAL LOAD, DUPLICATE GAP 0
  A0: sub r27, r4, r2 o1>A3
  L0: ld.w r60, p1, 0
  A3: sub r27, r4, r2 d1>A0
{ A1: or r28, r27, r5 o2>A2 | A2: or r28, r27, r5 d2>A1 }
  L0: st.w r27, p7+=4
  L0: st.w r28, p7+=4

; SPLIT DUPLICATE ON A0, EXTERNAL LOAD, CONSUMER GAP 0
  A1: add r29, r5, r3 o3>A0
  A0: add r29, r5, r3 d3>A1
  L0: ld.w r60, p1, 0
{ A2: sub r30, r29, r2 o4>A3 | A3: sub r30, r29, r2 d4>A2 }
  L0: st.w r29, p7+=4
  L0: st.w r30, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, EXTERNAL LOAD, GAP 0
{ A0: add r31, r0, 0 o5>A2 | A2: add r31, r0, 0 d5>A0 }
  L0: ld.w r60, p1, 0
  L0: st.w r31, p7+=4
  B: br.nez r31, skip_ext_0
{ A1: add r32, r0, 7 o6>A3 | A3: add r32, r0, 7 d6>A1 }
  L0: st.w r32, p7+=4
skip_ext_0:

; SAME-BUNDLE A0/A1, EXTERNAL LOAD, CONSUMER GAP 1
{ A0: add r33, r2, r3 o7>A1 | A1: add r33, r2, r3 d7>A0 }
  L0: ld.w r60, p1, 0
  B: bnop
{ A2: xor r34, r33, r4 o8>A3 | A3: xor r34, r33, r4 d8>A2 }
  L0: st.w r33, p7+=4
  L0: st.w r34, p7+=4

; SAME-BUNDLE A1/A0, EXTERNAL LOAD, CONSUMER GAP 1
{ A1: add r35, r2, r3 o9>A0 | A0: add r35, r2, r3 d9>A1 }
  L0: ld.w r60, p1, 0
  B: bnop
{ A2: xor r36, r35, r4 o10>A3 | A3: xor r36, r35, r4 d10>A2 }
  L0: st.w r35, p7+=4
  L0: st.w r36, p7+=4

; SPLIT ORIGINAL ON A0, EXTERNAL LOAD, DUPLICATE GAP 1
  A0: sub r37, r4, r2 o11>A3
  L0: ld.w r60, p1, 0
  B: bnop
  A3: sub r37, r4, r2 d11>A0
{ A1: or r38, r37, r5 o12>A2 | A2: or r38, r37, r5 d12>A1 }
  L0: st.w r37, p7+=4
  L0: st.w r38, p7+=4

; SPLIT DUPLICATE ON A0, EXTERNAL LOAD, CONSUMER GAP 1
  A1: add r39, r5, r3 o13>A0
  A0: add r39, r5, r3 d13>A1
  L0: ld.w r60, p1, 0
  B: bnop
{ A2: sub r40, r39, r2 o14>A3 | A3: sub r40, r39, r2 d14>A2 }
  L0: st.w r39, p7+=4
  L0: st.w r40, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, EXTERNAL LOAD, GAP 1
{ A0: add r41, r0, 0 o15>A2 | A2: add r41, r0, 0 d15>A0 }
  L0: ld.w r60, p1, 0
  B: bnop
  L0: st.w r41, p7+=4
  B: br.nez r41, skip_ext_1
{ A1: add r42, r0, 7 o0>A3 | A3: add r42, r0, 7 d0>A1 }
  L0: st.w r42, p7+=4
skip_ext_1:

; SAME-BUNDLE A0/A1, EXTERNAL LOAD, CONSUMER GAP 2
{ A0: add r43, r2, r3 o1>A1 | A1: add r43, r2, r3 d1>A0 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
{ A2: xor r44, r43, r4 o2>A3 | A3: xor r44, r43, r4 d2>A2 }
  L0: st.w r43, p7+=4
  L0: st.w r44, p7+=4

; SAME-BUNDLE A1/A0, EXTERNAL LOAD, CONSUMER GAP 2
{ A1: add r45, r2, r3 o3>A0 | A0: add r45, r2, r3 d3>A1 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
{ A2: xor r46, r45, r4 o4>A3 | A3: xor r46, r45, r4 d4>A2 }
  L0: st.w r45, p7+=4
  L0: st.w r46, p7+=4

; SPLIT ORIGINAL ON A0, EXTERNAL LOAD, DUPLICATE GAP 2
  A0: sub r47, r4, r2 o5>A3
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  A3: sub r47, r4, r2 d5>A0
{ A1: or r48, r47, r5 o6>A2 | A2: or r48, r47, r5 d6>A1 }
  L0: st.w r47, p7+=4
  L0: st.w r48, p7+=4

; SPLIT DUPLICATE ON A0, EXTERNAL LOAD, CONSUMER GAP 2
  A1: add r49, r5, r3 o7>A0
  A0: add r49, r5, r3 d7>A1
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
{ A2: sub r50, r49, r2 o8>A3 | A3: sub r50, r49, r2 d8>A2 }
  L0: st.w r49, p7+=4
  L0: st.w r50, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, EXTERNAL LOAD, GAP 2
{ A0: add r51, r0, 0 o9>A2 | A2: add r51, r0, 0 d9>A0 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  L0: st.w r51, p7+=4
  B: br.nez r51, skip_ext_2
{ A1: add r52, r0, 7 o10>A3 | A3: add r52, r0, 7 d10>A1 }
  L0: st.w r52, p7+=4
skip_ext_2:

; SAME-BUNDLE A0/A1, EXTERNAL LOAD, CONSUMER GAP 3
{ A0: add r53, r2, r3 o11>A1 | A1: add r53, r2, r3 d11>A0 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r54, r53, r4 o12>A3 | A3: xor r54, r53, r4 d12>A2 }
  L0: st.w r53, p7+=4
  L0: st.w r54, p7+=4

; SAME-BUNDLE A1/A0, EXTERNAL LOAD, CONSUMER GAP 3
{ A1: add r55, r2, r3 o13>A0 | A0: add r55, r2, r3 d13>A1 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r56, r55, r4 o14>A3 | A3: xor r56, r55, r4 d14>A2 }
  L0: st.w r55, p7+=4
  L0: st.w r56, p7+=4

; SPLIT ORIGINAL ON A0, EXTERNAL LOAD, DUPLICATE GAP 3
  A0: sub r10, r4, r2 o15>A3
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  A3: sub r10, r4, r2 d15>A0
{ A1: or r11, r10, r5 o0>A2 | A2: or r11, r10, r5 d0>A1 }
  L0: st.w r10, p7+=4
  L0: st.w r11, p7+=4

; SPLIT DUPLICATE ON A0, EXTERNAL LOAD, CONSUMER GAP 3
  A1: add r12, r5, r3 o1>A0
  A0: add r12, r5, r3 d1>A1
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
{ A2: sub r13, r12, r2 o2>A3 | A3: sub r13, r12, r2 d2>A2 }
  L0: st.w r12, p7+=4
  L0: st.w r13, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, EXTERNAL LOAD, GAP 3
{ A0: add r14, r0, 0 o3>A2 | A2: add r14, r0, 0 d3>A0 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r14, p7+=4
  B: br.nez r14, skip_ext_3
{ A1: add r15, r0, 7 o4>A3 | A3: add r15, r0, 7 d4>A1 }
  L0: st.w r15, p7+=4
skip_ext_3:

; SAME-BUNDLE A0/A1, EXTERNAL LOAD, CONSUMER GAP 4
{ A0: add r16, r2, r3 o5>A1 | A1: add r16, r2, r3 d5>A0 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r17, r16, r4 o6>A3 | A3: xor r17, r16, r4 d6>A2 }
  L0: st.w r16, p7+=4
  L0: st.w r17, p7+=4

; SAME-BUNDLE A1/A0, EXTERNAL LOAD, CONSUMER GAP 4
{ A1: add r18, r2, r3 o7>A0 | A0: add r18, r2, r3 d7>A1 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r19, r18, r4 o8>A3 | A3: xor r19, r18, r4 d8>A2 }
  L0: st.w r18, p7+=4
  L0: st.w r19, p7+=4

; SPLIT ORIGINAL ON A0, EXTERNAL LOAD, DUPLICATE GAP 4
  A0: sub r20, r4, r2 o9>A3
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  A3: sub r20, r4, r2 d9>A0
{ A1: or r21, r20, r5 o10>A2 | A2: or r21, r20, r5 d10>A1 }
  L0: st.w r20, p7+=4
  L0: st.w r21, p7+=4

; SPLIT DUPLICATE ON A0, EXTERNAL LOAD, CONSUMER GAP 4
  A1: add r22, r5, r3 o11>A0
  A0: add r22, r5, r3 d11>A1
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: sub r23, r22, r2 o12>A3 | A3: sub r23, r22, r2 d12>A2 }
  L0: st.w r22, p7+=4
  L0: st.w r23, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, EXTERNAL LOAD, GAP 4
{ A0: add r24, r0, 0 o13>A2 | A2: add r24, r0, 0 d13>A0 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r24, p7+=4
  B: br.nez r24, skip_ext_4
{ A1: add r25, r0, 7 o14>A3 | A3: add r25, r0, 7 d14>A1 }
  L0: st.w r25, p7+=4
skip_ext_4:

; SAME-BUNDLE A0/A1, EXTERNAL LOAD, CONSUMER GAP 5
{ A0: add r26, r2, r3 o15>A1 | A1: add r26, r2, r3 d15>A0 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r27, r26, r4 o0>A3 | A3: xor r27, r26, r4 d0>A2 }
  L0: st.w r26, p7+=4
  L0: st.w r27, p7+=4

; SAME-BUNDLE A1/A0, EXTERNAL LOAD, CONSUMER GAP 5
{ A1: add r28, r2, r3 o1>A0 | A0: add r28, r2, r3 d1>A1 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r29, r28, r4 o2>A3 | A3: xor r29, r28, r4 d2>A2 }
  L0: st.w r28, p7+=4
  L0: st.w r29, p7+=4

; SPLIT ORIGINAL ON A0, EXTERNAL LOAD, DUPLICATE GAP 5
  A0: sub r30, r4, r2 o3>A3
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  A3: sub r30, r4, r2 d3>A0
{ A1: or r31, r30, r5 o4>A2 | A2: or r31, r30, r5 d4>A1 }
  L0: st.w r30, p7+=4
  L0: st.w r31, p7+=4

; SPLIT DUPLICATE ON A0, EXTERNAL LOAD, CONSUMER GAP 5
  A1: add r32, r5, r3 o5>A0
  A0: add r32, r5, r3 d5>A1
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: sub r33, r32, r2 o6>A3 | A3: sub r33, r32, r2 d6>A2 }
  L0: st.w r32, p7+=4
  L0: st.w r33, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, EXTERNAL LOAD, GAP 5
{ A0: add r34, r0, 0 o7>A2 | A2: add r34, r0, 0 d7>A0 }
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r34, p7+=4
  B: br.nez r34, skip_ext_5
{ A1: add r35, r0, 7 o8>A3 | A3: add r35, r0, 7 d8>A1 }
  L0: st.w r35, p7+=4
skip_ext_5:

; SAME-BUNDLE A0/A1, BANK CONFLICT, CONSUMER GAP 0
{ A0: add r36, r2, r3 o9>A1 | A1: add r36, r2, r3 d9>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: xor r37, r36, r4 o10>A3 | A3: xor r37, r36, r4 d10>A2 }
  L0: st.w r36, p7+=4
  L0: st.w r37, p7+=4

; SAME-BUNDLE A1/A0, BANK CONFLICT, CONSUMER GAP 0
{ A1: add r38, r2, r3 o11>A0 | A0: add r38, r2, r3 d11>A1 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: xor r39, r38, r4 o12>A3 | A3: xor r39, r38, r4 d12>A2 }
  L0: st.w r38, p7+=4
  L0: st.w r39, p7+=4

; SPLIT ORIGINAL ON A0, BANK CONFLICT, DUPLICATE GAP 0
  A0: sub r40, r4, r2 o13>A3
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  A3: sub r40, r4, r2 d13>A0
{ A1: or r41, r40, r5 o14>A2 | A2: or r41, r40, r5 d14>A1 }
  L0: st.w r40, p7+=4
  L0: st.w r41, p7+=4

; SPLIT DUPLICATE ON A0, BANK CONFLICT, CONSUMER GAP 0
  A1: add r42, r5, r3 o15>A0
  A0: add r42, r5, r3 d15>A1
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: sub r43, r42, r2 o0>A3 | A3: sub r43, r42, r2 d0>A2 }
  L0: st.w r42, p7+=4
  L0: st.w r43, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, BANK CONFLICT, GAP 0
{ A0: add r44, r0, 0 o1>A2 | A2: add r44, r0, 0 d1>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  L0: st.w r44, p7+=4
  B: br.nez r44, skip_bank_0
{ A1: add r45, r0, 7 o2>A3 | A3: add r45, r0, 7 d2>A1 }
  L0: st.w r45, p7+=4
skip_bank_0:

; SAME-BUNDLE A0/A1, BANK CONFLICT, CONSUMER GAP 1
{ A0: add r46, r2, r3 o3>A1 | A1: add r46, r2, r3 d3>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
{ A2: xor r47, r46, r4 o4>A3 | A3: xor r47, r46, r4 d4>A2 }
  L0: st.w r46, p7+=4
  L0: st.w r47, p7+=4

; SAME-BUNDLE A1/A0, BANK CONFLICT, CONSUMER GAP 1
{ A1: add r48, r2, r3 o5>A0 | A0: add r48, r2, r3 d5>A1 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
{ A2: xor r49, r48, r4 o6>A3 | A3: xor r49, r48, r4 d6>A2 }
  L0: st.w r48, p7+=4
  L0: st.w r49, p7+=4

; SPLIT ORIGINAL ON A0, BANK CONFLICT, DUPLICATE GAP 1
  A0: sub r50, r4, r2 o7>A3
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  A3: sub r50, r4, r2 d7>A0
{ A1: or r51, r50, r5 o8>A2 | A2: or r51, r50, r5 d8>A1 }
  L0: st.w r50, p7+=4
  L0: st.w r51, p7+=4

; SPLIT DUPLICATE ON A0, BANK CONFLICT, CONSUMER GAP 1
  A1: add r52, r5, r3 o9>A0
  A0: add r52, r5, r3 d9>A1
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
{ A2: sub r53, r52, r2 o10>A3 | A3: sub r53, r52, r2 d10>A2 }
  L0: st.w r52, p7+=4
  L0: st.w r53, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, BANK CONFLICT, GAP 1
{ A0: add r54, r0, 0 o11>A2 | A2: add r54, r0, 0 d11>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  L0: st.w r54, p7+=4
  B: br.nez r54, skip_bank_1
{ A1: add r55, r0, 7 o12>A3 | A3: add r55, r0, 7 d12>A1 }
  L0: st.w r55, p7+=4
skip_bank_1:

; SAME-BUNDLE A0/A1, BANK CONFLICT, CONSUMER GAP 2
{ A0: add r56, r2, r3 o13>A1 | A1: add r56, r2, r3 d13>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
{ A2: xor r10, r56, r4 o14>A3 | A3: xor r10, r56, r4 d14>A2 }
  L0: st.w r56, p7+=4
  L0: st.w r10, p7+=4

; SAME-BUNDLE A1/A0, BANK CONFLICT, CONSUMER GAP 2
{ A1: add r11, r2, r3 o15>A0 | A0: add r11, r2, r3 d15>A1 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
{ A2: xor r12, r11, r4 o0>A3 | A3: xor r12, r11, r4 d0>A2 }
  L0: st.w r11, p7+=4
  L0: st.w r12, p7+=4

; SPLIT ORIGINAL ON A0, BANK CONFLICT, DUPLICATE GAP 2
  A0: sub r13, r4, r2 o1>A3
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  A3: sub r13, r4, r2 d1>A0
{ A1: or r14, r13, r5 o2>A2 | A2: or r14, r13, r5 d2>A1 }
  L0: st.w r13, p7+=4
  L0: st.w r14, p7+=4

; SPLIT DUPLICATE ON A0, BANK CONFLICT, CONSUMER GAP 2
  A1: add r15, r5, r3 o3>A0
  A0: add r15, r5, r3 d3>A1
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
{ A2: sub r16, r15, r2 o4>A3 | A3: sub r16, r15, r2 d4>A2 }
  L0: st.w r15, p7+=4
  L0: st.w r16, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, BANK CONFLICT, GAP 2
{ A0: add r17, r0, 0 o5>A2 | A2: add r17, r0, 0 d5>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  L0: st.w r17, p7+=4
  B: br.nez r17, skip_bank_2
{ A1: add r18, r0, 7 o6>A3 | A3: add r18, r0, 7 d6>A1 }
  L0: st.w r18, p7+=4
skip_bank_2:

; SAME-BUNDLE A0/A1, BANK CONFLICT, CONSUMER GAP 3
{ A0: add r19, r2, r3 o7>A1 | A1: add r19, r2, r3 d7>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r20, r19, r4 o8>A3 | A3: xor r20, r19, r4 d8>A2 }
  L0: st.w r19, p7+=4
  L0: st.w r20, p7+=4

; SAME-BUNDLE A1/A0, BANK CONFLICT, CONSUMER GAP 3
{ A1: add r21, r2, r3 o9>A0 | A0: add r21, r2, r3 d9>A1 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r22, r21, r4 o10>A3 | A3: xor r22, r21, r4 d10>A2 }
  L0: st.w r21, p7+=4
  L0: st.w r22, p7+=4

; SPLIT ORIGINAL ON A0, BANK CONFLICT, DUPLICATE GAP 3
  A0: sub r23, r4, r2 o11>A3
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  A3: sub r23, r4, r2 d11>A0
{ A1: or r24, r23, r5 o12>A2 | A2: or r24, r23, r5 d12>A1 }
  L0: st.w r23, p7+=4
  L0: st.w r24, p7+=4

; SPLIT DUPLICATE ON A0, BANK CONFLICT, CONSUMER GAP 3
  A1: add r25, r5, r3 o13>A0
  A0: add r25, r5, r3 d13>A1
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
{ A2: sub r26, r25, r2 o14>A3 | A3: sub r26, r25, r2 d14>A2 }
  L0: st.w r25, p7+=4
  L0: st.w r26, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, BANK CONFLICT, GAP 3
{ A0: add r27, r0, 0 o15>A2 | A2: add r27, r0, 0 d15>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r27, p7+=4
  B: br.nez r27, skip_bank_3
{ A1: add r28, r0, 7 o0>A3 | A3: add r28, r0, 7 d0>A1 }
  L0: st.w r28, p7+=4
skip_bank_3:

; SAME-BUNDLE A0/A1, BANK CONFLICT, CONSUMER GAP 4
{ A0: add r29, r2, r3 o1>A1 | A1: add r29, r2, r3 d1>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r30, r29, r4 o2>A3 | A3: xor r30, r29, r4 d2>A2 }
  L0: st.w r29, p7+=4
  L0: st.w r30, p7+=4

; SAME-BUNDLE A1/A0, BANK CONFLICT, CONSUMER GAP 4
{ A1: add r31, r2, r3 o3>A0 | A0: add r31, r2, r3 d3>A1 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r32, r31, r4 o4>A3 | A3: xor r32, r31, r4 d4>A2 }
  L0: st.w r31, p7+=4
  L0: st.w r32, p7+=4

; SPLIT ORIGINAL ON A0, BANK CONFLICT, DUPLICATE GAP 4
  A0: sub r33, r4, r2 o5>A3
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  A3: sub r33, r4, r2 d5>A0
{ A1: or r34, r33, r5 o6>A2 | A2: or r34, r33, r5 d6>A1 }
  L0: st.w r33, p7+=4
  L0: st.w r34, p7+=4

; SPLIT DUPLICATE ON A0, BANK CONFLICT, CONSUMER GAP 4
  A1: add r35, r5, r3 o7>A0
  A0: add r35, r5, r3 d7>A1
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: sub r36, r35, r2 o8>A3 | A3: sub r36, r35, r2 d8>A2 }
  L0: st.w r35, p7+=4
  L0: st.w r36, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, BANK CONFLICT, GAP 4
{ A0: add r37, r0, 0 o9>A2 | A2: add r37, r0, 0 d9>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r37, p7+=4
  B: br.nez r37, skip_bank_4
{ A1: add r38, r0, 7 o10>A3 | A3: add r38, r0, 7 d10>A1 }
  L0: st.w r38, p7+=4
skip_bank_4:

; SAME-BUNDLE A0/A1, BANK CONFLICT, CONSUMER GAP 5
{ A0: add r39, r2, r3 o11>A1 | A1: add r39, r2, r3 d11>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r40, r39, r4 o12>A3 | A3: xor r40, r39, r4 d12>A2 }
  L0: st.w r39, p7+=4
  L0: st.w r40, p7+=4

; SAME-BUNDLE A1/A0, BANK CONFLICT, CONSUMER GAP 5
{ A1: add r41, r2, r3 o13>A0 | A0: add r41, r2, r3 d13>A1 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: xor r42, r41, r4 o14>A3 | A3: xor r42, r41, r4 d14>A2 }
  L0: st.w r41, p7+=4
  L0: st.w r42, p7+=4

; SPLIT ORIGINAL ON A0, BANK CONFLICT, DUPLICATE GAP 5
  A0: sub r43, r4, r2 o15>A3
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  A3: sub r43, r4, r2 d15>A0
{ A1: or r44, r43, r5 o0>A2 | A2: or r44, r43, r5 d0>A1 }
  L0: st.w r43, p7+=4
  L0: st.w r44, p7+=4

; SPLIT DUPLICATE ON A0, BANK CONFLICT, CONSUMER GAP 5
  A1: add r45, r5, r3 o1>A0
  A0: add r45, r5, r3 d1>A1
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: sub r46, r45, r2 o2>A3 | A3: sub r46, r45, r2 d2>A2 }
  L0: st.w r45, p7+=4
  L0: st.w r46, p7+=4

; STORE AND BRANCH ON A SAME-BUNDLE RESULT, BANK CONFLICT, GAP 5
{ A0: add r47, r0, 0 o3>A2 | A2: add r47, r0, 0 d3>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r47, p7+=4
  B: br.nez r47, skip_bank_5
{ A1: add r48, r0, 7 o4>A3 | A3: add r48, r0, 7 d4>A1 }
  L0: st.w r48, p7+=4
skip_bank_5:

  B: csrr r57, flags
  L0: st.w r57, p7+=4
  B: halt

.org TABLE
.word 0x12345678, 0x8000ffff, 0x00017fff, 0xfffe0003, 0x7fff8001, 0x00000005, 0x11111111, 0x22222222
.org TABLE+0x40
.word 0xabcdef01
.org TABLE+0x80
.word 0x10203040
.org EXT
.word 0xcafef00d, 0
