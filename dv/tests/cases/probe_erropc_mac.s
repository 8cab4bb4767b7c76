.equ OUT, 0x20000
.equ TABLE, 0x21000
.equ EXT, 0x80000000

; SETUP, A0 MAC MARKED BEFORE ITS FIRST USE
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: pseti p1, EXT
{ A1: add r9, r0, 4 o0>A2 | A2: add r9, r0, 4 d0>A1 }
  B: csrw faultvec, r9

; ACCUMULATOR CHAIN ON A SAME-BUNDLE PAIR WITH THE ORIGINAL MARKED
{ A0: accw a1, r2 o1>A1 | A1: accw a1, r2 d1>A0 }
{ A0: mac a1, r3, r4 o2>A1 | A1: mac a1, r3, r4 d2>A0 }
{ A0: mac a1, r3, r5 o3>A1 | A1: mac a1, r3, r5 d3>A0 }
{ A1: mac a1, r4, r5 o4>A0 | A0: mac a1, r4, r5 d4>A1 }
{ A2: accr r10, a1 o5>A3 | A3: accr r10, a1 d5>A2 }
  L0: st.w r10, p7+=4

; SPLIT ACCUMULATING PAIR, DUPLICATE MARKED, CONSUMERS AT ONCE
  A2: mac a2, r3, r4 o6>A0
  A0: mac a2, r3, r4 d6>A2
{ A1: mac a3, r2, r5 o7>A3 | A3: mac a3, r2, r5 d7>A1 }
{ A2: accr r11, a2 o8>A1 | A1: accr r11, a2 d8>A2 }
{ A3: mac a2, r4, r4 o9>A1 | A1: mac a2, r4, r4 d9>A3 }
{ A2: extr r12, a2, 4 rnd=1 sat=1 o10>A3 | A3: extr r12, a2, 4 rnd=1 sat=1 d10>A2 }
  L0: st.w r11, p7+=4 | L1: st.w r12, p7, 4
  L0: ld.w r0, p7+=4

; SPLIT PAIR, ORIGINAL MARKED, EXTERNAL ACCESS BETWEEN
  A0: mul32 r13, r2, r3 o11>A3
  L0: ld.w r60, p1, 0
  A3: mul32 r13, r2, r3 d11>A0
{ A1: add r14, r13, 1 o12>A2 | A2: add r14, r13, 1 d12>A1 }
  L0: st.w r13, p7+=4 | L1: st.w r14, p7, 4
  L0: ld.w r0, p7+=4

; TWO-PASS OPERATIONS ON THE MARKED SLOT WITH HEALTHY PARTNERS
{ A0: mac32 a4, r2, r4 o13>A2 | A2: mac32 a4, r2, r4 d13>A0 }
{ A0: cmulq r15, r4, r5 o14>A1 | A1: cmulq r15, r4, r5 d14>A0 }
{ A0: mul32 r16, r15, r2 o15>A3 | A3: mul32 r16, r15, r2 d15>A0 }
{ A1: accrh r17, a4 o0>A3 | A3: accrh r17, a4 d0>A1 | A0: accr r18, a4 o1>A2 | A2: accr r18, a4 d1>A0 }
  L0: st.w r15, p7+=4 | L1: st.w r16, p7, 4
  L0: st.w r17, p7, 8 | L1: st.w r18, p7, 12
  B: csrr r19, flags
  L0: st.w r19, p7, 16
  B: halt

.org TABLE
.word 0x12345678, 0x8000ffff, 0x00017fff, 0xfffe0003
.org EXT
.word 0xcafef00d, 0
