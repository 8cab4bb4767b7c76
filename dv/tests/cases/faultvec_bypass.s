.equ OUT, 0x20000

; MARK THE ALU OF A0 AND THE MAC OF A2, USING A1 AND A3 ONLY
{ A1: add r1, r0, 0x401 o0>A3 | A3: add r1, r0, 0x401 d0>A1 }
  B: csrw faultvec, r1
  L0: pseti p7, OUT
{ A1: add r2, r0, 1000 o0>A3 | A3: add r2, r0, 1000 d0>A1 }
{ A1: add r3, r0, -77 o1>A3 | A3: add r3, r0, -77 d1>A1 }

; SAME-BUNDLE PAIRS WITH A0 MARKED, BACK-TO-BACK CONSUMERS
{ A0: add r5, r2, r3 o0>A1 | A1: add r5, r2, r3 d0>A0 }
{ A2: add r6, r5, 1 o1>A3 | A3: add r6, r5, 1 d1>A2 }
{ A1: sub r7, r6, r5 o2>A0 | A0: sub r7, r6, r5 d2>A1 }
{ A0: xor r8, r7, r5 o3>A1 | A1: xor r8, r7, r5 d3>A0 }
{ A2: add r9, r8, r7 o4>A3 | A3: add r9, r8, r7 d4>A2 }

; SPLIT PAIRS, ORIGINAL MARKED AND DUPLICATE MARKED
  A0: add r10, r9, 10 o5>A1
  A1: add r10, r9, 10 d5>A0
{ A2: add r11, r10, r10 o6>A3 | A3: add r11, r10, r10 d6>A2 }
  A1: add r12, r11, 1 o7>A0
  A0: add r12, r11, 1 d7>A1
{ A2: add r13, r12, 1 o8>A3 | A3: add r13, r12, 1 d8>A2 }
  L0: st.d r2, p7+=16 | L1: st.d r4, p7, 8
  L0: st.d r6, p7+=16 | L1: st.d r8, p7, 8
  L0: st.d r10, p7+=16 | L1: st.d r12, p7, 8

; ACCUMULATOR CHAIN ON A2 AND A3 WITH A2 MARKED
{ A2: mac a1, r2, r3 zero o9>A3 | A3: mac a1, r2, r3 zero d9>A2 }
{ A3: mac a1, r2, r2 o10>A2 | A2: mac a1, r2, r2 d10>A3 }
{ A2: mac a1, r3, r3 neg o11>A3 | A3: mac a1, r3, r3 neg d11>A2 }
  A2: mac a1, r5, r6 o12>A3
  A3: mac a1, r5, r6 d12>A2
  A3: mac a1, r6, r7 o13>A2
  A2: mac a1, r6, r7 d13>A3
{ A2: accr r14, a1 o14>A3 | A3: accr r14, a1 d14>A2 }
{ A1: accrh r15, a1 o15>A3 | A3: accrh r15, a1 d15>A1 }
{ A0: mul r16, r2, r3 o0>A1 | A1: mul r16, r2, r3 d0>A0 }
  L0: st.d r14, p7+=16 | L1: st.d r16, p7, 8

; MARKS STAY IN FAULTVEC
  B: csrr r18, faultvec
  L0: st.w r18, p7+=8
  B: halt
