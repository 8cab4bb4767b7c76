.equ OUT, 0x20000
.equ TABLE, 0x21000
.equ EXT, 0x80000000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: pseti p1, EXT | L1: pseti p2, TABLE+0x40
  L0: pseti p3, TABLE+0x80 | L1: ld.d r6, p0, 16

; MUL32, EXTERNAL LOAD HOLD BEFORE IT, GAP 0
  L0: ld.w r60, p1, 0
{ A0: mul32 r10, r2, r3 o0>A1 | A1: mul32 r10, r2, r3 d0>A0 }
{ A2: add r11, r10, r4 o1>A3 | A3: add r11, r10, r4 d1>A2 }
{ A0: mul r12, r10, r5 o2>A1 | A1: mul r12, r10, r5 d2>A0 }
  L0: st.w r12, p7+=4
  L0: st.w r10, p7+=4 | L1: st.w r11, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: mul32 r13, r2, r3 o3>A1 | A1: mul32 r13, r2, r3 d3>A0 }
  L0: ld.w r60, p1, 0
{ A2: add r14, r13, r4 o4>A3 | A3: add r14, r13, r4 d4>A2 }
{ A0: mul r15, r13, r5 o5>A1 | A1: mul r15, r13, r5 d5>A0 }
  L0: st.w r15, p7+=4
  L0: st.w r13, p7+=4 | L1: st.w r14, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL LOAD HOLD BEFORE IT, GAP 1
  L0: ld.w r60, p1, 0
  B: bnop
{ A0: mul32 r16, r2, r3 o6>A1 | A1: mul32 r16, r2, r3 d6>A0 }
{ A2: add r17, r16, r4 o7>A3 | A3: add r17, r16, r4 d7>A2 }
{ A0: mul r18, r16, r5 o8>A1 | A1: mul r18, r16, r5 d8>A0 }
  L0: st.w r18, p7+=4
  L0: st.w r16, p7+=4 | L1: st.w r17, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: mul32 r19, r2, r3 o9>A1 | A1: mul32 r19, r2, r3 d9>A0 }
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r20, r19, r4 o10>A3 | A3: add r20, r19, r4 d10>A2 }
{ A0: mul r21, r19, r5 o11>A1 | A1: mul r21, r19, r5 d11>A0 }
  L0: st.w r21, p7+=4
  L0: st.w r19, p7+=4 | L1: st.w r20, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL LOAD HOLD BEFORE IT, GAP 2
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
{ A0: mul32 r22, r2, r3 o12>A1 | A1: mul32 r22, r2, r3 d12>A0 }
{ A2: add r23, r22, r4 o13>A3 | A3: add r23, r22, r4 d13>A2 }
{ A0: mul r24, r22, r5 o14>A1 | A1: mul r24, r22, r5 d14>A0 }
  L0: st.w r24, p7+=4
  L0: st.w r22, p7+=4 | L1: st.w r23, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: mul32 r25, r2, r3 o15>A1 | A1: mul32 r25, r2, r3 d15>A0 }
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r26, r25, r4 o0>A3 | A3: add r26, r25, r4 d0>A2 }
{ A0: mul r27, r25, r5 o1>A1 | A1: mul r27, r25, r5 d1>A0 }
  L0: st.w r27, p7+=4
  L0: st.w r25, p7+=4 | L1: st.w r26, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL LOAD HOLD BEFORE IT, GAP 3
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
{ A0: mul32 r28, r2, r3 o2>A1 | A1: mul32 r28, r2, r3 d2>A0 }
{ A2: add r29, r28, r4 o3>A3 | A3: add r29, r28, r4 d3>A2 }
{ A0: mul r30, r28, r5 o4>A1 | A1: mul r30, r28, r5 d4>A0 }
  L0: st.w r30, p7+=4
  L0: st.w r28, p7+=4 | L1: st.w r29, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: mul32 r31, r2, r3 o5>A1 | A1: mul32 r31, r2, r3 d5>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r32, r31, r4 o6>A3 | A3: add r32, r31, r4 d6>A2 }
{ A0: mul r33, r31, r5 o7>A1 | A1: mul r33, r31, r5 d7>A0 }
  L0: st.w r33, p7+=4
  L0: st.w r31, p7+=4 | L1: st.w r32, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL LOAD HOLD BEFORE IT, GAP 4
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul32 r34, r2, r3 o8>A1 | A1: mul32 r34, r2, r3 d8>A0 }
{ A2: add r35, r34, r4 o9>A3 | A3: add r35, r34, r4 d9>A2 }
{ A0: mul r36, r34, r5 o10>A1 | A1: mul r36, r34, r5 d10>A0 }
  L0: st.w r36, p7+=4
  L0: st.w r34, p7+=4 | L1: st.w r35, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: mul32 r37, r2, r3 o11>A1 | A1: mul32 r37, r2, r3 d11>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r38, r37, r4 o12>A3 | A3: add r38, r37, r4 d12>A2 }
{ A0: mul r39, r37, r5 o13>A1 | A1: mul r39, r37, r5 d13>A0 }
  L0: st.w r39, p7+=4
  L0: st.w r37, p7+=4 | L1: st.w r38, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL LOAD HOLD BEFORE IT, GAP 5
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul32 r40, r2, r3 o14>A1 | A1: mul32 r40, r2, r3 d14>A0 }
{ A2: add r41, r40, r4 o15>A3 | A3: add r41, r40, r4 d15>A2 }
{ A0: mul r42, r40, r5 o0>A1 | A1: mul r42, r40, r5 d0>A0 }
  L0: st.w r42, p7+=4
  L0: st.w r40, p7+=4 | L1: st.w r41, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: mul32 r43, r2, r3 o1>A1 | A1: mul32 r43, r2, r3 d1>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r44, r43, r4 o2>A3 | A3: add r44, r43, r4 d2>A2 }
{ A0: mul r45, r43, r5 o3>A1 | A1: mul r45, r43, r5 d3>A0 }
  L0: st.w r45, p7+=4
  L0: st.w r43, p7+=4 | L1: st.w r44, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE IT, GAP 0
  L0: st.w r2, p1, 8
{ A0: mul32 r46, r2, r3 o4>A1 | A1: mul32 r46, r2, r3 d4>A0 }
{ A2: add r47, r46, r4 o5>A3 | A3: add r47, r46, r4 d5>A2 }
{ A0: mul r48, r46, r5 o6>A1 | A1: mul r48, r46, r5 d6>A0 }
  L0: st.w r48, p7+=4
  L0: st.w r46, p7+=4 | L1: st.w r47, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: mul32 r49, r2, r3 o7>A1 | A1: mul32 r49, r2, r3 d7>A0 }
  L0: st.w r2, p1, 8
{ A2: add r50, r49, r4 o8>A3 | A3: add r50, r49, r4 d8>A2 }
{ A0: mul r51, r49, r5 o9>A1 | A1: mul r51, r49, r5 d9>A0 }
  L0: st.w r51, p7+=4
  L0: st.w r49, p7+=4 | L1: st.w r50, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE IT, GAP 1
  L0: st.w r2, p1, 8
  B: bnop
{ A0: mul32 r52, r2, r3 o10>A1 | A1: mul32 r52, r2, r3 d10>A0 }
{ A2: add r53, r52, r4 o11>A3 | A3: add r53, r52, r4 d11>A2 }
{ A0: mul r54, r52, r5 o12>A1 | A1: mul r54, r52, r5 d12>A0 }
  L0: st.w r54, p7+=4
  L0: st.w r52, p7+=4 | L1: st.w r53, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: mul32 r55, r2, r3 o13>A1 | A1: mul32 r55, r2, r3 d13>A0 }
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r56, r55, r4 o14>A3 | A3: add r56, r55, r4 d14>A2 }
{ A0: mul r57, r55, r5 o15>A1 | A1: mul r57, r55, r5 d15>A0 }
  L0: st.w r57, p7+=4
  L0: st.w r55, p7+=4 | L1: st.w r56, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE IT, GAP 2
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
{ A0: mul32 r58, r2, r3 o0>A1 | A1: mul32 r58, r2, r3 d0>A0 }
{ A2: add r10, r58, r4 o1>A3 | A3: add r10, r58, r4 d1>A2 }
{ A0: mul r11, r58, r5 o2>A1 | A1: mul r11, r58, r5 d2>A0 }
  L0: st.w r11, p7+=4
  L0: st.w r58, p7+=4 | L1: st.w r10, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: mul32 r12, r2, r3 o3>A1 | A1: mul32 r12, r2, r3 d3>A0 }
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r13, r12, r4 o4>A3 | A3: add r13, r12, r4 d4>A2 }
{ A0: mul r14, r12, r5 o5>A1 | A1: mul r14, r12, r5 d5>A0 }
  L0: st.w r14, p7+=4
  L0: st.w r12, p7+=4 | L1: st.w r13, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE IT, GAP 3
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
{ A0: mul32 r15, r2, r3 o6>A1 | A1: mul32 r15, r2, r3 d6>A0 }
{ A2: add r16, r15, r4 o7>A3 | A3: add r16, r15, r4 d7>A2 }
{ A0: mul r17, r15, r5 o8>A1 | A1: mul r17, r15, r5 d8>A0 }
  L0: st.w r17, p7+=4
  L0: st.w r15, p7+=4 | L1: st.w r16, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: mul32 r18, r2, r3 o9>A1 | A1: mul32 r18, r2, r3 d9>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r19, r18, r4 o10>A3 | A3: add r19, r18, r4 d10>A2 }
{ A0: mul r20, r18, r5 o11>A1 | A1: mul r20, r18, r5 d11>A0 }
  L0: st.w r20, p7+=4
  L0: st.w r18, p7+=4 | L1: st.w r19, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE IT, GAP 4
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul32 r21, r2, r3 o12>A1 | A1: mul32 r21, r2, r3 d12>A0 }
{ A2: add r22, r21, r4 o13>A3 | A3: add r22, r21, r4 d13>A2 }
{ A0: mul r23, r21, r5 o14>A1 | A1: mul r23, r21, r5 d14>A0 }
  L0: st.w r23, p7+=4
  L0: st.w r21, p7+=4 | L1: st.w r22, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: mul32 r24, r2, r3 o15>A1 | A1: mul32 r24, r2, r3 d15>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r25, r24, r4 o0>A3 | A3: add r25, r24, r4 d0>A2 }
{ A0: mul r26, r24, r5 o1>A1 | A1: mul r26, r24, r5 d1>A0 }
  L0: st.w r26, p7+=4
  L0: st.w r24, p7+=4 | L1: st.w r25, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE IT, GAP 5
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul32 r27, r2, r3 o2>A1 | A1: mul32 r27, r2, r3 d2>A0 }
{ A2: add r28, r27, r4 o3>A3 | A3: add r28, r27, r4 d3>A2 }
{ A0: mul r29, r27, r5 o4>A1 | A1: mul r29, r27, r5 d4>A0 }
  L0: st.w r29, p7+=4
  L0: st.w r27, p7+=4 | L1: st.w r28, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: mul32 r30, r2, r3 o5>A1 | A1: mul32 r30, r2, r3 d5>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r31, r30, r4 o6>A3 | A3: add r31, r30, r4 d6>A2 }
{ A0: mul r32, r30, r5 o7>A1 | A1: mul r32, r30, r5 d7>A0 }
  L0: st.w r32, p7+=4
  L0: st.w r30, p7+=4 | L1: st.w r31, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE IT, GAP 0
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A0: mul32 r33, r2, r3 o8>A1 | A1: mul32 r33, r2, r3 d8>A0 }
{ A2: add r34, r33, r4 o9>A3 | A3: add r34, r33, r4 d9>A2 }
{ A0: mul r35, r33, r5 o10>A1 | A1: mul r35, r33, r5 d10>A0 }
  L0: st.w r35, p7+=4
  L0: st.w r33, p7+=4 | L1: st.w r34, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: mul32 r36, r2, r3 o11>A1 | A1: mul32 r36, r2, r3 d11>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r37, r36, r4 o12>A3 | A3: add r37, r36, r4 d12>A2 }
{ A0: mul r38, r36, r5 o13>A1 | A1: mul r38, r36, r5 d13>A0 }
  L0: st.w r38, p7+=4
  L0: st.w r36, p7+=4 | L1: st.w r37, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE IT, GAP 1
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
{ A0: mul32 r39, r2, r3 o14>A1 | A1: mul32 r39, r2, r3 d14>A0 }
{ A2: add r40, r39, r4 o15>A3 | A3: add r40, r39, r4 d15>A2 }
{ A0: mul r41, r39, r5 o0>A1 | A1: mul r41, r39, r5 d0>A0 }
  L0: st.w r41, p7+=4
  L0: st.w r39, p7+=4 | L1: st.w r40, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: mul32 r42, r2, r3 o1>A1 | A1: mul32 r42, r2, r3 d1>A0 }
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r43, r42, r4 o2>A3 | A3: add r43, r42, r4 d2>A2 }
{ A0: mul r44, r42, r5 o3>A1 | A1: mul r44, r42, r5 d3>A0 }
  L0: st.w r44, p7+=4
  L0: st.w r42, p7+=4 | L1: st.w r43, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE IT, GAP 2
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
{ A0: mul32 r45, r2, r3 o4>A1 | A1: mul32 r45, r2, r3 d4>A0 }
{ A2: add r46, r45, r4 o5>A3 | A3: add r46, r45, r4 d5>A2 }
{ A0: mul r47, r45, r5 o6>A1 | A1: mul r47, r45, r5 d6>A0 }
  L0: st.w r47, p7+=4
  L0: st.w r45, p7+=4 | L1: st.w r46, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: mul32 r48, r2, r3 o7>A1 | A1: mul32 r48, r2, r3 d7>A0 }
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r49, r48, r4 o8>A3 | A3: add r49, r48, r4 d8>A2 }
{ A0: mul r50, r48, r5 o9>A1 | A1: mul r50, r48, r5 d9>A0 }
  L0: st.w r50, p7+=4
  L0: st.w r48, p7+=4 | L1: st.w r49, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE IT, GAP 3
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
{ A0: mul32 r51, r2, r3 o10>A1 | A1: mul32 r51, r2, r3 d10>A0 }
{ A2: add r52, r51, r4 o11>A3 | A3: add r52, r51, r4 d11>A2 }
{ A0: mul r53, r51, r5 o12>A1 | A1: mul r53, r51, r5 d12>A0 }
  L0: st.w r53, p7+=4
  L0: st.w r51, p7+=4 | L1: st.w r52, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: mul32 r54, r2, r3 o13>A1 | A1: mul32 r54, r2, r3 d13>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r55, r54, r4 o14>A3 | A3: add r55, r54, r4 d14>A2 }
{ A0: mul r56, r54, r5 o15>A1 | A1: mul r56, r54, r5 d15>A0 }
  L0: st.w r56, p7+=4
  L0: st.w r54, p7+=4 | L1: st.w r55, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE IT, GAP 4
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul32 r57, r2, r3 o0>A1 | A1: mul32 r57, r2, r3 d0>A0 }
{ A2: add r58, r57, r4 o1>A3 | A3: add r58, r57, r4 d1>A2 }
{ A0: mul r10, r57, r5 o2>A1 | A1: mul r10, r57, r5 d2>A0 }
  L0: st.w r10, p7+=4
  L0: st.w r57, p7+=4 | L1: st.w r58, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: mul32 r11, r2, r3 o3>A1 | A1: mul32 r11, r2, r3 d3>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r12, r11, r4 o4>A3 | A3: add r12, r11, r4 d4>A2 }
{ A0: mul r13, r11, r5 o5>A1 | A1: mul r13, r11, r5 d5>A0 }
  L0: st.w r13, p7+=4
  L0: st.w r11, p7+=4 | L1: st.w r12, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE IT, GAP 5
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul32 r14, r2, r3 o6>A1 | A1: mul32 r14, r2, r3 d6>A0 }
{ A2: add r15, r14, r4 o7>A3 | A3: add r15, r14, r4 d7>A2 }
{ A0: mul r16, r14, r5 o8>A1 | A1: mul r16, r14, r5 d8>A0 }
  L0: st.w r16, p7+=4
  L0: st.w r14, p7+=4 | L1: st.w r15, p7, 4
  L0: ld.w r0, p7+=8

; MUL32, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: mul32 r17, r2, r3 o9>A1 | A1: mul32 r17, r2, r3 d9>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r18, r17, r4 o10>A3 | A3: add r18, r17, r4 d10>A2 }
{ A0: mul r19, r17, r5 o11>A1 | A1: mul r19, r17, r5 d11>A0 }
  L0: st.w r19, p7+=4
  L0: st.w r17, p7+=4 | L1: st.w r18, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE IT, GAP 0
  L0: ld.w r60, p1, 0
{ A0: cmulq r20, r2, r3 o12>A1 | A1: cmulq r20, r2, r3 d12>A0 }
{ A2: add r21, r20, r4 o13>A3 | A3: add r21, r20, r4 d13>A2 }
{ A0: mul r22, r20, r5 o14>A1 | A1: mul r22, r20, r5 d14>A0 }
  L0: st.w r22, p7+=4
  L0: st.w r20, p7+=4 | L1: st.w r21, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: cmulq r23, r2, r3 o15>A1 | A1: cmulq r23, r2, r3 d15>A0 }
  L0: ld.w r60, p1, 0
{ A2: add r24, r23, r4 o0>A3 | A3: add r24, r23, r4 d0>A2 }
{ A0: mul r25, r23, r5 o1>A1 | A1: mul r25, r23, r5 d1>A0 }
  L0: st.w r25, p7+=4
  L0: st.w r23, p7+=4 | L1: st.w r24, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE IT, GAP 1
  L0: ld.w r60, p1, 0
  B: bnop
{ A0: cmulq r26, r2, r3 o2>A1 | A1: cmulq r26, r2, r3 d2>A0 }
{ A2: add r27, r26, r4 o3>A3 | A3: add r27, r26, r4 d3>A2 }
{ A0: mul r28, r26, r5 o4>A1 | A1: mul r28, r26, r5 d4>A0 }
  L0: st.w r28, p7+=4
  L0: st.w r26, p7+=4 | L1: st.w r27, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: cmulq r29, r2, r3 o5>A1 | A1: cmulq r29, r2, r3 d5>A0 }
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r30, r29, r4 o6>A3 | A3: add r30, r29, r4 d6>A2 }
{ A0: mul r31, r29, r5 o7>A1 | A1: mul r31, r29, r5 d7>A0 }
  L0: st.w r31, p7+=4
  L0: st.w r29, p7+=4 | L1: st.w r30, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE IT, GAP 2
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
{ A0: cmulq r32, r2, r3 o8>A1 | A1: cmulq r32, r2, r3 d8>A0 }
{ A2: add r33, r32, r4 o9>A3 | A3: add r33, r32, r4 d9>A2 }
{ A0: mul r34, r32, r5 o10>A1 | A1: mul r34, r32, r5 d10>A0 }
  L0: st.w r34, p7+=4
  L0: st.w r32, p7+=4 | L1: st.w r33, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: cmulq r35, r2, r3 o11>A1 | A1: cmulq r35, r2, r3 d11>A0 }
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r36, r35, r4 o12>A3 | A3: add r36, r35, r4 d12>A2 }
{ A0: mul r37, r35, r5 o13>A1 | A1: mul r37, r35, r5 d13>A0 }
  L0: st.w r37, p7+=4
  L0: st.w r35, p7+=4 | L1: st.w r36, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE IT, GAP 3
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
{ A0: cmulq r38, r2, r3 o14>A1 | A1: cmulq r38, r2, r3 d14>A0 }
{ A2: add r39, r38, r4 o15>A3 | A3: add r39, r38, r4 d15>A2 }
{ A0: mul r40, r38, r5 o0>A1 | A1: mul r40, r38, r5 d0>A0 }
  L0: st.w r40, p7+=4
  L0: st.w r38, p7+=4 | L1: st.w r39, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: cmulq r41, r2, r3 o1>A1 | A1: cmulq r41, r2, r3 d1>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r42, r41, r4 o2>A3 | A3: add r42, r41, r4 d2>A2 }
{ A0: mul r43, r41, r5 o3>A1 | A1: mul r43, r41, r5 d3>A0 }
  L0: st.w r43, p7+=4
  L0: st.w r41, p7+=4 | L1: st.w r42, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE IT, GAP 4
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: cmulq r44, r2, r3 o4>A1 | A1: cmulq r44, r2, r3 d4>A0 }
{ A2: add r45, r44, r4 o5>A3 | A3: add r45, r44, r4 d5>A2 }
{ A0: mul r46, r44, r5 o6>A1 | A1: mul r46, r44, r5 d6>A0 }
  L0: st.w r46, p7+=4
  L0: st.w r44, p7+=4 | L1: st.w r45, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: cmulq r47, r2, r3 o7>A1 | A1: cmulq r47, r2, r3 d7>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r48, r47, r4 o8>A3 | A3: add r48, r47, r4 d8>A2 }
{ A0: mul r49, r47, r5 o9>A1 | A1: mul r49, r47, r5 d9>A0 }
  L0: st.w r49, p7+=4
  L0: st.w r47, p7+=4 | L1: st.w r48, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE IT, GAP 5
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: cmulq r50, r2, r3 o10>A1 | A1: cmulq r50, r2, r3 d10>A0 }
{ A2: add r51, r50, r4 o11>A3 | A3: add r51, r50, r4 d11>A2 }
{ A0: mul r52, r50, r5 o12>A1 | A1: mul r52, r50, r5 d12>A0 }
  L0: st.w r52, p7+=4
  L0: st.w r50, p7+=4 | L1: st.w r51, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: cmulq r53, r2, r3 o13>A1 | A1: cmulq r53, r2, r3 d13>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r54, r53, r4 o14>A3 | A3: add r54, r53, r4 d14>A2 }
{ A0: mul r55, r53, r5 o15>A1 | A1: mul r55, r53, r5 d15>A0 }
  L0: st.w r55, p7+=4
  L0: st.w r53, p7+=4 | L1: st.w r54, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE IT, GAP 0
  L0: st.w r2, p1, 8
{ A0: cmulq r56, r2, r3 o0>A1 | A1: cmulq r56, r2, r3 d0>A0 }
{ A2: add r57, r56, r4 o1>A3 | A3: add r57, r56, r4 d1>A2 }
{ A0: mul r58, r56, r5 o2>A1 | A1: mul r58, r56, r5 d2>A0 }
  L0: st.w r58, p7+=4
  L0: st.w r56, p7+=4 | L1: st.w r57, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: cmulq r10, r2, r3 o3>A1 | A1: cmulq r10, r2, r3 d3>A0 }
  L0: st.w r2, p1, 8
{ A2: add r11, r10, r4 o4>A3 | A3: add r11, r10, r4 d4>A2 }
{ A0: mul r12, r10, r5 o5>A1 | A1: mul r12, r10, r5 d5>A0 }
  L0: st.w r12, p7+=4
  L0: st.w r10, p7+=4 | L1: st.w r11, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE IT, GAP 1
  L0: st.w r2, p1, 8
  B: bnop
{ A0: cmulq r13, r2, r3 o6>A1 | A1: cmulq r13, r2, r3 d6>A0 }
{ A2: add r14, r13, r4 o7>A3 | A3: add r14, r13, r4 d7>A2 }
{ A0: mul r15, r13, r5 o8>A1 | A1: mul r15, r13, r5 d8>A0 }
  L0: st.w r15, p7+=4
  L0: st.w r13, p7+=4 | L1: st.w r14, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: cmulq r16, r2, r3 o9>A1 | A1: cmulq r16, r2, r3 d9>A0 }
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r17, r16, r4 o10>A3 | A3: add r17, r16, r4 d10>A2 }
{ A0: mul r18, r16, r5 o11>A1 | A1: mul r18, r16, r5 d11>A0 }
  L0: st.w r18, p7+=4
  L0: st.w r16, p7+=4 | L1: st.w r17, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE IT, GAP 2
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
{ A0: cmulq r19, r2, r3 o12>A1 | A1: cmulq r19, r2, r3 d12>A0 }
{ A2: add r20, r19, r4 o13>A3 | A3: add r20, r19, r4 d13>A2 }
{ A0: mul r21, r19, r5 o14>A1 | A1: mul r21, r19, r5 d14>A0 }
  L0: st.w r21, p7+=4
  L0: st.w r19, p7+=4 | L1: st.w r20, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: cmulq r22, r2, r3 o15>A1 | A1: cmulq r22, r2, r3 d15>A0 }
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r23, r22, r4 o0>A3 | A3: add r23, r22, r4 d0>A2 }
{ A0: mul r24, r22, r5 o1>A1 | A1: mul r24, r22, r5 d1>A0 }
  L0: st.w r24, p7+=4
  L0: st.w r22, p7+=4 | L1: st.w r23, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE IT, GAP 3
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
{ A0: cmulq r25, r2, r3 o2>A1 | A1: cmulq r25, r2, r3 d2>A0 }
{ A2: add r26, r25, r4 o3>A3 | A3: add r26, r25, r4 d3>A2 }
{ A0: mul r27, r25, r5 o4>A1 | A1: mul r27, r25, r5 d4>A0 }
  L0: st.w r27, p7+=4
  L0: st.w r25, p7+=4 | L1: st.w r26, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: cmulq r28, r2, r3 o5>A1 | A1: cmulq r28, r2, r3 d5>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r29, r28, r4 o6>A3 | A3: add r29, r28, r4 d6>A2 }
{ A0: mul r30, r28, r5 o7>A1 | A1: mul r30, r28, r5 d7>A0 }
  L0: st.w r30, p7+=4
  L0: st.w r28, p7+=4 | L1: st.w r29, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE IT, GAP 4
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: cmulq r31, r2, r3 o8>A1 | A1: cmulq r31, r2, r3 d8>A0 }
{ A2: add r32, r31, r4 o9>A3 | A3: add r32, r31, r4 d9>A2 }
{ A0: mul r33, r31, r5 o10>A1 | A1: mul r33, r31, r5 d10>A0 }
  L0: st.w r33, p7+=4
  L0: st.w r31, p7+=4 | L1: st.w r32, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: cmulq r34, r2, r3 o11>A1 | A1: cmulq r34, r2, r3 d11>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r35, r34, r4 o12>A3 | A3: add r35, r34, r4 d12>A2 }
{ A0: mul r36, r34, r5 o13>A1 | A1: mul r36, r34, r5 d13>A0 }
  L0: st.w r36, p7+=4
  L0: st.w r34, p7+=4 | L1: st.w r35, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE IT, GAP 5
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: cmulq r37, r2, r3 o14>A1 | A1: cmulq r37, r2, r3 d14>A0 }
{ A2: add r38, r37, r4 o15>A3 | A3: add r38, r37, r4 d15>A2 }
{ A0: mul r39, r37, r5 o0>A1 | A1: mul r39, r37, r5 d0>A0 }
  L0: st.w r39, p7+=4
  L0: st.w r37, p7+=4 | L1: st.w r38, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: cmulq r40, r2, r3 o1>A1 | A1: cmulq r40, r2, r3 d1>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r41, r40, r4 o2>A3 | A3: add r41, r40, r4 d2>A2 }
{ A0: mul r42, r40, r5 o3>A1 | A1: mul r42, r40, r5 d3>A0 }
  L0: st.w r42, p7+=4
  L0: st.w r40, p7+=4 | L1: st.w r41, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE IT, GAP 0
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A0: cmulq r43, r2, r3 o4>A1 | A1: cmulq r43, r2, r3 d4>A0 }
{ A2: add r44, r43, r4 o5>A3 | A3: add r44, r43, r4 d5>A2 }
{ A0: mul r45, r43, r5 o6>A1 | A1: mul r45, r43, r5 d6>A0 }
  L0: st.w r45, p7+=4
  L0: st.w r43, p7+=4 | L1: st.w r44, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: cmulq r46, r2, r3 o7>A1 | A1: cmulq r46, r2, r3 d7>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r47, r46, r4 o8>A3 | A3: add r47, r46, r4 d8>A2 }
{ A0: mul r48, r46, r5 o9>A1 | A1: mul r48, r46, r5 d9>A0 }
  L0: st.w r48, p7+=4
  L0: st.w r46, p7+=4 | L1: st.w r47, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE IT, GAP 1
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
{ A0: cmulq r49, r2, r3 o10>A1 | A1: cmulq r49, r2, r3 d10>A0 }
{ A2: add r50, r49, r4 o11>A3 | A3: add r50, r49, r4 d11>A2 }
{ A0: mul r51, r49, r5 o12>A1 | A1: mul r51, r49, r5 d12>A0 }
  L0: st.w r51, p7+=4
  L0: st.w r49, p7+=4 | L1: st.w r50, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: cmulq r52, r2, r3 o13>A1 | A1: cmulq r52, r2, r3 d13>A0 }
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r53, r52, r4 o14>A3 | A3: add r53, r52, r4 d14>A2 }
{ A0: mul r54, r52, r5 o15>A1 | A1: mul r54, r52, r5 d15>A0 }
  L0: st.w r54, p7+=4
  L0: st.w r52, p7+=4 | L1: st.w r53, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE IT, GAP 2
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
{ A0: cmulq r55, r2, r3 o0>A1 | A1: cmulq r55, r2, r3 d0>A0 }
{ A2: add r56, r55, r4 o1>A3 | A3: add r56, r55, r4 d1>A2 }
{ A0: mul r57, r55, r5 o2>A1 | A1: mul r57, r55, r5 d2>A0 }
  L0: st.w r57, p7+=4
  L0: st.w r55, p7+=4 | L1: st.w r56, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: cmulq r58, r2, r3 o3>A1 | A1: cmulq r58, r2, r3 d3>A0 }
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r10, r58, r4 o4>A3 | A3: add r10, r58, r4 d4>A2 }
{ A0: mul r11, r58, r5 o5>A1 | A1: mul r11, r58, r5 d5>A0 }
  L0: st.w r11, p7+=4
  L0: st.w r58, p7+=4 | L1: st.w r10, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE IT, GAP 3
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
{ A0: cmulq r12, r2, r3 o6>A1 | A1: cmulq r12, r2, r3 d6>A0 }
{ A2: add r13, r12, r4 o7>A3 | A3: add r13, r12, r4 d7>A2 }
{ A0: mul r14, r12, r5 o8>A1 | A1: mul r14, r12, r5 d8>A0 }
  L0: st.w r14, p7+=4
  L0: st.w r12, p7+=4 | L1: st.w r13, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: cmulq r15, r2, r3 o9>A1 | A1: cmulq r15, r2, r3 d9>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r16, r15, r4 o10>A3 | A3: add r16, r15, r4 d10>A2 }
{ A0: mul r17, r15, r5 o11>A1 | A1: mul r17, r15, r5 d11>A0 }
  L0: st.w r17, p7+=4
  L0: st.w r15, p7+=4 | L1: st.w r16, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE IT, GAP 4
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: cmulq r18, r2, r3 o12>A1 | A1: cmulq r18, r2, r3 d12>A0 }
{ A2: add r19, r18, r4 o13>A3 | A3: add r19, r18, r4 d13>A2 }
{ A0: mul r20, r18, r5 o14>A1 | A1: mul r20, r18, r5 d14>A0 }
  L0: st.w r20, p7+=4
  L0: st.w r18, p7+=4 | L1: st.w r19, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: cmulq r21, r2, r3 o15>A1 | A1: cmulq r21, r2, r3 d15>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r22, r21, r4 o0>A3 | A3: add r22, r21, r4 d0>A2 }
{ A0: mul r23, r21, r5 o1>A1 | A1: mul r23, r21, r5 d1>A0 }
  L0: st.w r23, p7+=4
  L0: st.w r21, p7+=4 | L1: st.w r22, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE IT, GAP 5
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: cmulq r24, r2, r3 o2>A1 | A1: cmulq r24, r2, r3 d2>A0 }
{ A2: add r25, r24, r4 o3>A3 | A3: add r25, r24, r4 d3>A2 }
{ A0: mul r26, r24, r5 o4>A1 | A1: mul r26, r24, r5 d4>A0 }
  L0: st.w r26, p7+=4
  L0: st.w r24, p7+=4 | L1: st.w r25, p7, 4
  L0: ld.w r0, p7+=8

; CMULQ, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: cmulq r27, r2, r3 o5>A1 | A1: cmulq r27, r2, r3 d5>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r28, r27, r4 o6>A3 | A3: add r28, r27, r4 d6>A2 }
{ A0: mul r29, r27, r5 o7>A1 | A1: mul r29, r27, r5 d7>A0 }
  L0: st.w r29, p7+=4
  L0: st.w r27, p7+=4 | L1: st.w r28, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE IT, GAP 0
  L0: ld.w r60, p1, 0
{ A0: mul r30, r2, r3 o8>A1 | A1: mul r30, r2, r3 d8>A0 }
{ A2: add r31, r30, r4 o9>A3 | A3: add r31, r30, r4 d9>A2 }
  L0: st.w r30, p7+=4 | L1: st.w r31, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: mul r32, r2, r3 o10>A1 | A1: mul r32, r2, r3 d10>A0 }
  L0: ld.w r60, p1, 0
{ A2: add r33, r32, r4 o11>A3 | A3: add r33, r32, r4 d11>A2 }
  L0: st.w r32, p7+=4 | L1: st.w r33, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE IT, GAP 1
  L0: ld.w r60, p1, 0
  B: bnop
{ A0: mul r34, r2, r3 o12>A1 | A1: mul r34, r2, r3 d12>A0 }
{ A2: add r35, r34, r4 o13>A3 | A3: add r35, r34, r4 d13>A2 }
  L0: st.w r34, p7+=4 | L1: st.w r35, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: mul r36, r2, r3 o14>A1 | A1: mul r36, r2, r3 d14>A0 }
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r37, r36, r4 o15>A3 | A3: add r37, r36, r4 d15>A2 }
  L0: st.w r36, p7+=4 | L1: st.w r37, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE IT, GAP 2
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
{ A0: mul r38, r2, r3 o0>A1 | A1: mul r38, r2, r3 d0>A0 }
{ A2: add r39, r38, r4 o1>A3 | A3: add r39, r38, r4 d1>A2 }
  L0: st.w r38, p7+=4 | L1: st.w r39, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: mul r40, r2, r3 o2>A1 | A1: mul r40, r2, r3 d2>A0 }
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r41, r40, r4 o3>A3 | A3: add r41, r40, r4 d3>A2 }
  L0: st.w r40, p7+=4 | L1: st.w r41, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE IT, GAP 3
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
{ A0: mul r42, r2, r3 o4>A1 | A1: mul r42, r2, r3 d4>A0 }
{ A2: add r43, r42, r4 o5>A3 | A3: add r43, r42, r4 d5>A2 }
  L0: st.w r42, p7+=4 | L1: st.w r43, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: mul r44, r2, r3 o6>A1 | A1: mul r44, r2, r3 d6>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r45, r44, r4 o7>A3 | A3: add r45, r44, r4 d7>A2 }
  L0: st.w r44, p7+=4 | L1: st.w r45, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE IT, GAP 4
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul r46, r2, r3 o8>A1 | A1: mul r46, r2, r3 d8>A0 }
{ A2: add r47, r46, r4 o9>A3 | A3: add r47, r46, r4 d9>A2 }
  L0: st.w r46, p7+=4 | L1: st.w r47, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: mul r48, r2, r3 o10>A1 | A1: mul r48, r2, r3 d10>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r49, r48, r4 o11>A3 | A3: add r49, r48, r4 d11>A2 }
  L0: st.w r48, p7+=4 | L1: st.w r49, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE IT, GAP 5
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul r50, r2, r3 o12>A1 | A1: mul r50, r2, r3 d12>A0 }
{ A2: add r51, r50, r4 o13>A3 | A3: add r51, r50, r4 d13>A2 }
  L0: st.w r50, p7+=4 | L1: st.w r51, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: mul r52, r2, r3 o14>A1 | A1: mul r52, r2, r3 d14>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r53, r52, r4 o15>A3 | A3: add r53, r52, r4 d15>A2 }
  L0: st.w r52, p7+=4 | L1: st.w r53, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE IT, GAP 0
  L0: st.w r2, p1, 8
{ A0: mul r54, r2, r3 o0>A1 | A1: mul r54, r2, r3 d0>A0 }
{ A2: add r55, r54, r4 o1>A3 | A3: add r55, r54, r4 d1>A2 }
  L0: st.w r54, p7+=4 | L1: st.w r55, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: mul r56, r2, r3 o2>A1 | A1: mul r56, r2, r3 d2>A0 }
  L0: st.w r2, p1, 8
{ A2: add r57, r56, r4 o3>A3 | A3: add r57, r56, r4 d3>A2 }
  L0: st.w r56, p7+=4 | L1: st.w r57, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE IT, GAP 1
  L0: st.w r2, p1, 8
  B: bnop
{ A0: mul r58, r2, r3 o4>A1 | A1: mul r58, r2, r3 d4>A0 }
{ A2: add r10, r58, r4 o5>A3 | A3: add r10, r58, r4 d5>A2 }
  L0: st.w r58, p7+=4 | L1: st.w r10, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: mul r11, r2, r3 o6>A1 | A1: mul r11, r2, r3 d6>A0 }
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r12, r11, r4 o7>A3 | A3: add r12, r11, r4 d7>A2 }
  L0: st.w r11, p7+=4 | L1: st.w r12, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE IT, GAP 2
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
{ A0: mul r13, r2, r3 o8>A1 | A1: mul r13, r2, r3 d8>A0 }
{ A2: add r14, r13, r4 o9>A3 | A3: add r14, r13, r4 d9>A2 }
  L0: st.w r13, p7+=4 | L1: st.w r14, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: mul r15, r2, r3 o10>A1 | A1: mul r15, r2, r3 d10>A0 }
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r16, r15, r4 o11>A3 | A3: add r16, r15, r4 d11>A2 }
  L0: st.w r15, p7+=4 | L1: st.w r16, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE IT, GAP 3
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
{ A0: mul r17, r2, r3 o12>A1 | A1: mul r17, r2, r3 d12>A0 }
{ A2: add r18, r17, r4 o13>A3 | A3: add r18, r17, r4 d13>A2 }
  L0: st.w r17, p7+=4 | L1: st.w r18, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: mul r19, r2, r3 o14>A1 | A1: mul r19, r2, r3 d14>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r20, r19, r4 o15>A3 | A3: add r20, r19, r4 d15>A2 }
  L0: st.w r19, p7+=4 | L1: st.w r20, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE IT, GAP 4
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul r21, r2, r3 o0>A1 | A1: mul r21, r2, r3 d0>A0 }
{ A2: add r22, r21, r4 o1>A3 | A3: add r22, r21, r4 d1>A2 }
  L0: st.w r21, p7+=4 | L1: st.w r22, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: mul r23, r2, r3 o2>A1 | A1: mul r23, r2, r3 d2>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r24, r23, r4 o3>A3 | A3: add r24, r23, r4 d3>A2 }
  L0: st.w r23, p7+=4 | L1: st.w r24, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE IT, GAP 5
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul r25, r2, r3 o4>A1 | A1: mul r25, r2, r3 d4>A0 }
{ A2: add r26, r25, r4 o5>A3 | A3: add r26, r25, r4 d5>A2 }
  L0: st.w r25, p7+=4 | L1: st.w r26, p7, 4
  L0: ld.w r0, p7+=8

; MUL, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: mul r27, r2, r3 o6>A1 | A1: mul r27, r2, r3 d6>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r28, r27, r4 o7>A3 | A3: add r28, r27, r4 d7>A2 }
  L0: st.w r27, p7+=4 | L1: st.w r28, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE IT, GAP 0
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A0: mul r29, r2, r3 o8>A1 | A1: mul r29, r2, r3 d8>A0 }
{ A2: add r30, r29, r4 o9>A3 | A3: add r30, r29, r4 d9>A2 }
  L0: st.w r29, p7+=4 | L1: st.w r30, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: mul r31, r2, r3 o10>A1 | A1: mul r31, r2, r3 d10>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r32, r31, r4 o11>A3 | A3: add r32, r31, r4 d11>A2 }
  L0: st.w r31, p7+=4 | L1: st.w r32, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE IT, GAP 1
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
{ A0: mul r33, r2, r3 o12>A1 | A1: mul r33, r2, r3 d12>A0 }
{ A2: add r34, r33, r4 o13>A3 | A3: add r34, r33, r4 d13>A2 }
  L0: st.w r33, p7+=4 | L1: st.w r34, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: mul r35, r2, r3 o14>A1 | A1: mul r35, r2, r3 d14>A0 }
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r36, r35, r4 o15>A3 | A3: add r36, r35, r4 d15>A2 }
  L0: st.w r35, p7+=4 | L1: st.w r36, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE IT, GAP 2
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
{ A0: mul r37, r2, r3 o0>A1 | A1: mul r37, r2, r3 d0>A0 }
{ A2: add r38, r37, r4 o1>A3 | A3: add r38, r37, r4 d1>A2 }
  L0: st.w r37, p7+=4 | L1: st.w r38, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: mul r39, r2, r3 o2>A1 | A1: mul r39, r2, r3 d2>A0 }
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r40, r39, r4 o3>A3 | A3: add r40, r39, r4 d3>A2 }
  L0: st.w r39, p7+=4 | L1: st.w r40, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE IT, GAP 3
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
{ A0: mul r41, r2, r3 o4>A1 | A1: mul r41, r2, r3 d4>A0 }
{ A2: add r42, r41, r4 o5>A3 | A3: add r42, r41, r4 d5>A2 }
  L0: st.w r41, p7+=4 | L1: st.w r42, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: mul r43, r2, r3 o6>A1 | A1: mul r43, r2, r3 d6>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r44, r43, r4 o7>A3 | A3: add r44, r43, r4 d7>A2 }
  L0: st.w r43, p7+=4 | L1: st.w r44, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE IT, GAP 4
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul r45, r2, r3 o8>A1 | A1: mul r45, r2, r3 d8>A0 }
{ A2: add r46, r45, r4 o9>A3 | A3: add r46, r45, r4 d9>A2 }
  L0: st.w r45, p7+=4 | L1: st.w r46, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: mul r47, r2, r3 o10>A1 | A1: mul r47, r2, r3 d10>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r48, r47, r4 o11>A3 | A3: add r48, r47, r4 d11>A2 }
  L0: st.w r47, p7+=4 | L1: st.w r48, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE IT, GAP 5
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: mul r49, r2, r3 o12>A1 | A1: mul r49, r2, r3 d12>A0 }
{ A2: add r50, r49, r4 o13>A3 | A3: add r50, r49, r4 d13>A2 }
  L0: st.w r49, p7+=4 | L1: st.w r50, p7, 4
  L0: ld.w r0, p7+=8

; MUL, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: mul r51, r2, r3 o14>A1 | A1: mul r51, r2, r3 d14>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r52, r51, r4 o15>A3 | A3: add r52, r51, r4 d15>A2 }
  L0: st.w r51, p7+=4 | L1: st.w r52, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE IT, GAP 0
  L0: ld.w r60, p1, 0
{ A0: add r53, r2, r3 o0>A1 | A1: add r53, r2, r3 d0>A0 }
{ A2: add r54, r53, r4 o1>A3 | A3: add r54, r53, r4 d1>A2 }
  L0: st.w r53, p7+=4 | L1: st.w r54, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: add r55, r2, r3 o2>A1 | A1: add r55, r2, r3 d2>A0 }
  L0: ld.w r60, p1, 0
{ A2: add r56, r55, r4 o3>A3 | A3: add r56, r55, r4 d3>A2 }
  L0: st.w r55, p7+=4 | L1: st.w r56, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE IT, GAP 1
  L0: ld.w r60, p1, 0
  B: bnop
{ A0: add r57, r2, r3 o4>A1 | A1: add r57, r2, r3 d4>A0 }
{ A2: add r58, r57, r4 o5>A3 | A3: add r58, r57, r4 d5>A2 }
  L0: st.w r57, p7+=4 | L1: st.w r58, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: add r10, r2, r3 o6>A1 | A1: add r10, r2, r3 d6>A0 }
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r11, r10, r4 o7>A3 | A3: add r11, r10, r4 d7>A2 }
  L0: st.w r10, p7+=4 | L1: st.w r11, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE IT, GAP 2
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
{ A0: add r12, r2, r3 o8>A1 | A1: add r12, r2, r3 d8>A0 }
{ A2: add r13, r12, r4 o9>A3 | A3: add r13, r12, r4 d9>A2 }
  L0: st.w r12, p7+=4 | L1: st.w r13, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: add r14, r2, r3 o10>A1 | A1: add r14, r2, r3 d10>A0 }
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r15, r14, r4 o11>A3 | A3: add r15, r14, r4 d11>A2 }
  L0: st.w r14, p7+=4 | L1: st.w r15, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE IT, GAP 3
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
{ A0: add r16, r2, r3 o12>A1 | A1: add r16, r2, r3 d12>A0 }
{ A2: add r17, r16, r4 o13>A3 | A3: add r17, r16, r4 d13>A2 }
  L0: st.w r16, p7+=4 | L1: st.w r17, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: add r18, r2, r3 o14>A1 | A1: add r18, r2, r3 d14>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r19, r18, r4 o15>A3 | A3: add r19, r18, r4 d15>A2 }
  L0: st.w r18, p7+=4 | L1: st.w r19, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE IT, GAP 4
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: add r20, r2, r3 o0>A1 | A1: add r20, r2, r3 d0>A0 }
{ A2: add r21, r20, r4 o1>A3 | A3: add r21, r20, r4 d1>A2 }
  L0: st.w r20, p7+=4 | L1: st.w r21, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: add r22, r2, r3 o2>A1 | A1: add r22, r2, r3 d2>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r23, r22, r4 o3>A3 | A3: add r23, r22, r4 d3>A2 }
  L0: st.w r22, p7+=4 | L1: st.w r23, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE IT, GAP 5
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: add r24, r2, r3 o4>A1 | A1: add r24, r2, r3 d4>A0 }
{ A2: add r25, r24, r4 o5>A3 | A3: add r25, r24, r4 d5>A2 }
  L0: st.w r24, p7+=4 | L1: st.w r25, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL LOAD HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: add r26, r2, r3 o6>A1 | A1: add r26, r2, r3 d6>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r60, p1, 0
{ A2: add r27, r26, r4 o7>A3 | A3: add r27, r26, r4 d7>A2 }
  L0: st.w r26, p7+=4 | L1: st.w r27, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE IT, GAP 0
  L0: st.w r2, p1, 8
{ A0: add r28, r2, r3 o8>A1 | A1: add r28, r2, r3 d8>A0 }
{ A2: add r29, r28, r4 o9>A3 | A3: add r29, r28, r4 d9>A2 }
  L0: st.w r28, p7+=4 | L1: st.w r29, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: add r30, r2, r3 o10>A1 | A1: add r30, r2, r3 d10>A0 }
  L0: st.w r2, p1, 8
{ A2: add r31, r30, r4 o11>A3 | A3: add r31, r30, r4 d11>A2 }
  L0: st.w r30, p7+=4 | L1: st.w r31, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE IT, GAP 1
  L0: st.w r2, p1, 8
  B: bnop
{ A0: add r32, r2, r3 o12>A1 | A1: add r32, r2, r3 d12>A0 }
{ A2: add r33, r32, r4 o13>A3 | A3: add r33, r32, r4 d13>A2 }
  L0: st.w r32, p7+=4 | L1: st.w r33, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: add r34, r2, r3 o14>A1 | A1: add r34, r2, r3 d14>A0 }
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r35, r34, r4 o15>A3 | A3: add r35, r34, r4 d15>A2 }
  L0: st.w r34, p7+=4 | L1: st.w r35, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE IT, GAP 2
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
{ A0: add r36, r2, r3 o0>A1 | A1: add r36, r2, r3 d0>A0 }
{ A2: add r37, r36, r4 o1>A3 | A3: add r37, r36, r4 d1>A2 }
  L0: st.w r36, p7+=4 | L1: st.w r37, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: add r38, r2, r3 o2>A1 | A1: add r38, r2, r3 d2>A0 }
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r39, r38, r4 o3>A3 | A3: add r39, r38, r4 d3>A2 }
  L0: st.w r38, p7+=4 | L1: st.w r39, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE IT, GAP 3
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
{ A0: add r40, r2, r3 o4>A1 | A1: add r40, r2, r3 d4>A0 }
{ A2: add r41, r40, r4 o5>A3 | A3: add r41, r40, r4 d5>A2 }
  L0: st.w r40, p7+=4 | L1: st.w r41, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: add r42, r2, r3 o6>A1 | A1: add r42, r2, r3 d6>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r43, r42, r4 o7>A3 | A3: add r43, r42, r4 d7>A2 }
  L0: st.w r42, p7+=4 | L1: st.w r43, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE IT, GAP 4
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: add r44, r2, r3 o8>A1 | A1: add r44, r2, r3 d8>A0 }
{ A2: add r45, r44, r4 o9>A3 | A3: add r45, r44, r4 d9>A2 }
  L0: st.w r44, p7+=4 | L1: st.w r45, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: add r46, r2, r3 o10>A1 | A1: add r46, r2, r3 d10>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r47, r46, r4 o11>A3 | A3: add r47, r46, r4 d11>A2 }
  L0: st.w r46, p7+=4 | L1: st.w r47, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE IT, GAP 5
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: add r48, r2, r3 o12>A1 | A1: add r48, r2, r3 d12>A0 }
{ A2: add r49, r48, r4 o13>A3 | A3: add r49, r48, r4 d13>A2 }
  L0: st.w r48, p7+=4 | L1: st.w r49, p7, 4
  L0: ld.w r0, p7+=8

; ADD, EXTERNAL STORE HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: add r50, r2, r3 o14>A1 | A1: add r50, r2, r3 d14>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: st.w r2, p1, 8
{ A2: add r51, r50, r4 o15>A3 | A3: add r51, r50, r4 d15>A2 }
  L0: st.w r50, p7+=4 | L1: st.w r51, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE IT, GAP 0
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A0: add r52, r2, r3 o0>A1 | A1: add r52, r2, r3 d0>A0 }
{ A2: add r53, r52, r4 o1>A3 | A3: add r53, r52, r4 d1>A2 }
  L0: st.w r52, p7+=4 | L1: st.w r53, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 0
{ A0: add r54, r2, r3 o2>A1 | A1: add r54, r2, r3 d2>A0 }
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r55, r54, r4 o3>A3 | A3: add r55, r54, r4 d3>A2 }
  L0: st.w r54, p7+=4 | L1: st.w r55, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE IT, GAP 1
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
{ A0: add r56, r2, r3 o4>A1 | A1: add r56, r2, r3 d4>A0 }
{ A2: add r57, r56, r4 o5>A3 | A3: add r57, r56, r4 d5>A2 }
  L0: st.w r56, p7+=4 | L1: st.w r57, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 1
{ A0: add r58, r2, r3 o6>A1 | A1: add r58, r2, r3 d6>A0 }
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r10, r58, r4 o7>A3 | A3: add r10, r58, r4 d7>A2 }
  L0: st.w r58, p7+=4 | L1: st.w r10, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE IT, GAP 2
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
{ A0: add r11, r2, r3 o8>A1 | A1: add r11, r2, r3 d8>A0 }
{ A2: add r12, r11, r4 o9>A3 | A3: add r12, r11, r4 d9>A2 }
  L0: st.w r11, p7+=4 | L1: st.w r12, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 2
{ A0: add r13, r2, r3 o10>A1 | A1: add r13, r2, r3 d10>A0 }
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r14, r13, r4 o11>A3 | A3: add r14, r13, r4 d11>A2 }
  L0: st.w r13, p7+=4 | L1: st.w r14, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE IT, GAP 3
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
{ A0: add r15, r2, r3 o12>A1 | A1: add r15, r2, r3 d12>A0 }
{ A2: add r16, r15, r4 o13>A3 | A3: add r16, r15, r4 d13>A2 }
  L0: st.w r15, p7+=4 | L1: st.w r16, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 3
{ A0: add r17, r2, r3 o14>A1 | A1: add r17, r2, r3 d14>A0 }
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r18, r17, r4 o15>A3 | A3: add r18, r17, r4 d15>A2 }
  L0: st.w r17, p7+=4 | L1: st.w r18, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE IT, GAP 4
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: add r19, r2, r3 o0>A1 | A1: add r19, r2, r3 d0>A0 }
{ A2: add r20, r19, r4 o1>A3 | A3: add r20, r19, r4 d1>A2 }
  L0: st.w r19, p7+=4 | L1: st.w r20, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 4
{ A0: add r21, r2, r3 o2>A1 | A1: add r21, r2, r3 d2>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r22, r21, r4 o3>A3 | A3: add r22, r21, r4 d3>A2 }
  L0: st.w r21, p7+=4 | L1: st.w r22, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE IT, GAP 5
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: add r23, r2, r3 o4>A1 | A1: add r23, r2, r3 d4>A0 }
{ A2: add r24, r23, r4 o5>A3 | A3: add r24, r23, r4 d5>A2 }
  L0: st.w r23, p7+=4 | L1: st.w r24, p7, 4
  L0: ld.w r0, p7+=8

; ADD, BANK CONFLICT HOLD BEFORE ITS CONSUMER, GAP 5
{ A0: add r25, r2, r3 o6>A1 | A1: add r25, r2, r3 d6>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
{ A2: add r26, r25, r4 o7>A3 | A3: add r26, r25, r4 d7>A2 }
  L0: st.w r25, p7+=4 | L1: st.w r26, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A EXTERNAL LOAD HOLD, GAP 0
  A0: mul32 r27, r2, r4 o8>A2
  L0: ld.w r60, p1, 0
  A2: mul32 r27, r2, r4 d8>A0
{ A1: add r63, r27, r6 o9>A3 | A3: add r63, r27, r6 d9>A1 }
  L0: st.w r27, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A EXTERNAL LOAD HOLD, GAP 1
  A0: mul32 r28, r2, r4 o10>A2
  L0: ld.w r60, p1, 0
  B: bnop
  A2: mul32 r28, r2, r4 d10>A0
{ A1: add r63, r28, r6 o11>A3 | A3: add r63, r28, r6 d11>A1 }
  L0: st.w r28, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A EXTERNAL LOAD HOLD, GAP 2
  A0: mul32 r29, r2, r4 o12>A2
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  A2: mul32 r29, r2, r4 d12>A0
{ A1: add r63, r29, r6 o13>A3 | A3: add r63, r29, r6 d13>A1 }
  L0: st.w r29, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A EXTERNAL LOAD HOLD, GAP 3
  A0: mul32 r30, r2, r4 o14>A2
  L0: ld.w r60, p1, 0
  B: bnop
  B: bnop
  B: bnop
  A2: mul32 r30, r2, r4 d14>A0
{ A1: add r63, r30, r6 o15>A3 | A3: add r63, r30, r6 d15>A1 }
  L0: st.w r30, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A EXTERNAL STORE HOLD, GAP 0
  A0: mul32 r31, r2, r4 o0>A2
  L0: st.w r2, p1, 8
  A2: mul32 r31, r2, r4 d0>A0
{ A1: add r63, r31, r6 o1>A3 | A3: add r63, r31, r6 d1>A1 }
  L0: st.w r31, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A EXTERNAL STORE HOLD, GAP 1
  A0: mul32 r32, r2, r4 o2>A2
  L0: st.w r2, p1, 8
  B: bnop
  A2: mul32 r32, r2, r4 d2>A0
{ A1: add r63, r32, r6 o3>A3 | A3: add r63, r32, r6 d3>A1 }
  L0: st.w r32, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A EXTERNAL STORE HOLD, GAP 2
  A0: mul32 r33, r2, r4 o4>A2
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  A2: mul32 r33, r2, r4 d4>A0
{ A1: add r63, r33, r6 o5>A3 | A3: add r63, r33, r6 d5>A1 }
  L0: st.w r33, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A EXTERNAL STORE HOLD, GAP 3
  A0: mul32 r34, r2, r4 o6>A2
  L0: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  A2: mul32 r34, r2, r4 d6>A0
{ A1: add r63, r34, r6 o7>A3 | A3: add r63, r34, r6 d7>A1 }
  L0: st.w r34, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A BANK CONFLICT HOLD, GAP 0
  A0: mul32 r35, r2, r4 o8>A2
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  A2: mul32 r35, r2, r4 d8>A0
{ A1: add r63, r35, r6 o9>A3 | A3: add r63, r35, r6 d9>A1 }
  L0: st.w r35, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A BANK CONFLICT HOLD, GAP 1
  A0: mul32 r36, r2, r4 o10>A2
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  A2: mul32 r36, r2, r4 d10>A0
{ A1: add r63, r36, r6 o11>A3 | A3: add r63, r36, r6 d11>A1 }
  L0: st.w r36, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A BANK CONFLICT HOLD, GAP 2
  A0: mul32 r37, r2, r4 o12>A2
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  A2: mul32 r37, r2, r4 d12>A0
{ A1: add r63, r37, r6 o13>A3 | A3: add r63, r37, r6 d13>A1 }
  L0: st.w r37, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

; SPLIT MUL32 ACROSS A BANK CONFLICT HOLD, GAP 3
  A0: mul32 r38, r2, r4 o14>A2
  L0: ld.w r61, p2, 0 | L1: ld.w r62, p3, 0
  B: bnop
  B: bnop
  B: bnop
  A2: mul32 r38, r2, r4 d14>A0
{ A1: add r63, r38, r6 o15>A3 | A3: add r63, r38, r6 d15>A1 }
  L0: st.w r38, p7+=4 | L1: st.w r63, p7, 4
  L0: ld.w r0, p7+=8

  B: halt

.org TABLE
.word 0x12345678, 0x8000ffff, 0x00017fff, 0xfffe0003, 0x7fff8001, 0x00000005, 0x11111111, 0x22222222
.org TABLE+0x40
.word 0xabcdef01
.org TABLE+0x80
.word 0x10203040
.org EXT
.word 0xcafef00d, 0
