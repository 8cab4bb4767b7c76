.equ OUT, 0x20000
.equ TABLE, 0x21000

; OPERANDS
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0+=16 | L1: ld.d r4, p0, 8

; SPLIT PAIRS AT DISTANCE ONE TO THREE
  A0: add r10, r2, r3 o0>A1
  A1: add r10, r2, r3 d0>A0
  A2: sub r11, r4, r2 o1>A3
  L0: lnop
  A3: sub r11, r4, r2 d1>A2
  A1: xor r12, r3, r5 o2>A2
  B: bnop
  L1: lnop
  A2: xor r12, r3, r5 d2>A1
  L0: st.d r10, p7+=8 | L1: st.w r12, p7, 8
  L0: ld.w r0, p7+=8

; IN-PLACE SPLIT ALU PAIR
{ A0: add r13, r2, r0 o3>A1 | A1: add r13, r2, r0 d3>A0 }
  A0: add r13, r13, r3 o4>A3
  A3: add r13, r13, r3 d4>A0
  A2: sra r14, r13, 1 o5>A1
  A1: sra r14, r13, 1 d5>A2
  L0: st.d r14, p7+=8

; IN-PLACE SPLIT ACCUMULATING MAC
{ A0: accw a1, r2 zero o6>A1 | A1: accw a1, r2 zero d6>A0 }
  A2: mac a1, r3, r4 o7>A0
  A0: mac a1, r3, r4 d7>A2
  A3: cmacr a1, r4, r5 o8>A1
  B: bnop
  A1: cmacr a1, r4, r5 d8>A3
{ A0: accr r16, a1 o9>A2 | A2: accr r16, a1 d9>A0 | A1: accrh r17, a1 o10>A3 | A3: accrh r17, a1 d10>A1 }
  L0: st.d r16, p7+=8

; OVERLAPPING PAIRS
  A0: add r18, r2, r4 o11>A1 | A2: mul r19, r3, r4 o12>A3
  A1: add r18, r2, r4 d11>A0 | A3: mul r19, r3, r4 d12>A2
  A0: sub r20, r3, r2 o13>A2
  A2: sub r20, r3, r2 d13>A0 | A1: and r21, r4, r5 o14>A3
  A3: and r21, r4, r5 d14>A1
  A0: add r22, r20, r21 o15>A1 | A1: add r22, r20, r21 d15>A0
  L0: st.d r18, p7+=16 | L1: st.d r20, p7, 8
  L0: st.w r22, p7+=8

; SAME-BUNDLE PAIRS FEEDING THE NEXT BUNDLE
{ A0: add r24, r2, r3 o0>A1 | A1: add r24, r2, r3 d0>A0 }
{ A2: add r25, r24, r24 o1>A3 | A3: add r25, r24, r24 d1>A2 }
{ A0: mul r26, r25, r25 o2>A2 | A2: mul r26, r25, r25 d2>A0 }
{ A1: add r27, r26, r25 o3>A3 | A3: add r27, r26, r25 d3>A1 }
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8

; ENTRY REUSE RIGHT AFTER ITS CLOSE
  A0: add r28, r2, r5 o4>A3
  A3: add r28, r2, r5 d4>A0
  A3: add r29, r28, r5 o4>A0
  A0: add r29, r28, r5 d4>A3
  L0: st.d r28, p7+=8

; PAIR ACROSS A LOOP BACK EDGE
{ A0: add r30, r2, r0 o5>A1 | A1: add r30, r2, r0 d5>A0 }
  A0: add r30, r30, r3 o6>A1 | B: loop0 edge_end, 4
  A1: add r30, r30, r3 d6>A0
  L0: lnop
edge_end:
  A0: add r30, r30, r3 o6>A1
  A1: add r30, r30, r3 d6>A0
  L0: st.w r30, p7+=8

; EVERY SLOT ORDER, SAME BUNDLE AND SPLIT
{ A0: sub r40, r4, r2 o0>A1 | A1: sub r40, r4, r2 d0>A0 }
  A0: xor r41, r40, r5 o1>A1
  A1: xor r41, r40, r5 d1>A0
  L0: st.d r40, p7+=8
{ A0: sub r40, r4, r2 o2>A2 | A2: sub r40, r4, r2 d2>A0 }
  A0: xor r41, r40, r5 o3>A2
  A2: xor r41, r40, r5 d3>A0
  L0: st.d r40, p7+=8
{ A0: sub r40, r4, r2 o4>A3 | A3: sub r40, r4, r2 d4>A0 }
  A0: xor r41, r40, r5 o5>A3
  A3: xor r41, r40, r5 d5>A0
  L0: st.d r40, p7+=8
{ A1: sub r40, r4, r2 o6>A0 | A0: sub r40, r4, r2 d6>A1 }
  A1: xor r41, r40, r5 o7>A0
  A0: xor r41, r40, r5 d7>A1
  L0: st.d r40, p7+=8
{ A1: sub r40, r4, r2 o8>A2 | A2: sub r40, r4, r2 d8>A1 }
  A1: xor r41, r40, r5 o9>A2
  A2: xor r41, r40, r5 d9>A1
  L0: st.d r40, p7+=8
{ A1: sub r40, r4, r2 o10>A3 | A3: sub r40, r4, r2 d10>A1 }
  A1: xor r41, r40, r5 o11>A3
  A3: xor r41, r40, r5 d11>A1
  L0: st.d r40, p7+=8
{ A2: sub r40, r4, r2 o12>A0 | A0: sub r40, r4, r2 d12>A2 }
  A2: xor r41, r40, r5 o13>A0
  A0: xor r41, r40, r5 d13>A2
  L0: st.d r40, p7+=8
{ A2: sub r40, r4, r2 o14>A1 | A1: sub r40, r4, r2 d14>A2 }
  A2: xor r41, r40, r5 o15>A1
  A1: xor r41, r40, r5 d15>A2
  L0: st.d r40, p7+=8
{ A2: sub r40, r4, r2 o0>A3 | A3: sub r40, r4, r2 d0>A2 }
  A2: xor r41, r40, r5 o1>A3
  A3: xor r41, r40, r5 d1>A2
  L0: st.d r40, p7+=8
{ A3: sub r40, r4, r2 o2>A0 | A0: sub r40, r4, r2 d2>A3 }
  A3: xor r41, r40, r5 o3>A0
  A0: xor r41, r40, r5 d3>A3
  L0: st.d r40, p7+=8
{ A3: sub r40, r4, r2 o4>A1 | A1: sub r40, r4, r2 d4>A3 }
  A3: xor r41, r40, r5 o5>A1
  A1: xor r41, r40, r5 d5>A3
  L0: st.d r40, p7+=8
{ A3: sub r40, r4, r2 o6>A2 | A2: sub r40, r4, r2 d6>A3 }
  A3: xor r41, r40, r5 o7>A2
  A2: xor r41, r40, r5 d7>A3
  L0: st.d r40, p7+=8

; END
  B: csrr r62, trfopen
  L0: st.w r62, p7+=8
  B: halt

.org TABLE
.word 0x00001234, 0x00000011
.word 0x7fff8001, 0xa5a50f0f
