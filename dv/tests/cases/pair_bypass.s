.equ OUT, 0x20000
.equ TABLE, 0x21000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
{ A1: add r6, r5, 0 o0>A3 | A3: add r6, r5, 0 d0>A1 }

; DUPLICATE IN A0 COMMITS AT C WHILE E1 READS IT
; The duplicate sits in a lower slot than its original. The load-use wait of
; the third bundle leaves a bubble in E3 when the reader reaches E1.
{ A0: add r6, r2, r3 d1>A2 | A1: sub r1, r4, r2 o4>A0 | A2: add r6, r2, r3 o1>A0 | L0: ld.w r9, p0, 16 }
  A0: sub r1, r4, r2 d4>A1
{ A1: xor r11, r2, r9 o5>A3 | A3: xor r11, r2, r9 d5>A1 }
{ A2: xor r7, r6, r4 o2>A0 | A0: xor r7, r6, r4 d2>A2 }
  L0: st.d r6, p7+=8

; THE SAME PAIR, CONSUMER ONE TO FIVE BUNDLES BEHIND
{ A0: add r6, r6, r3 d3>A2 | A2: add r6, r6, r3 o3>A0 }
{ A2: sub r12, r6, r2 o6>A0 | A0: sub r12, r6, r2 d6>A2 }
{ A0: add r6, r6, r4 d7>A2 | A2: add r6, r6, r4 o7>A0 }
  L0: lnop
{ A2: sub r13, r2, r6 o8>A1 | A1: sub r13, r2, r6 d8>A2 }
{ A0: add r6, r6, r5 d9>A2 | A2: add r6, r6, r5 o9>A0 }
  L0: lnop
  L1: lnop
{ A1: and r14, r4, r6 o10>A2 | A2: and r14, r4, r6 d10>A1 }
{ A0: xor r6, r6, r2 d11>A2 | A2: xor r6, r6, r2 o11>A0 }
  L0: lnop
  L1: lnop
  B: bnop
{ A2: add r15, r6, r6 o12>A0 | A0: add r15, r6, r6 d12>A2 }
{ A0: sub r6, r6, r3 d13>A2 | A2: sub r6, r6, r3 o13>A0 }
  L0: lnop
  L1: lnop
  B: bnop
  L0: lnop
{ A2: add r16, r6, r4 o14>A0 | A0: add r16, r6, r4 d14>A2 }
  L0: st.d r12, p7+=8
  L0: st.d r14, p7+=8
  L0: st.w r16, p7+=8

; LOAD-USE BUBBLES BETWEEN THE PAIR AND ITS READER
{ A0: add r6, r6, r3 d15>A2 | A2: add r6, r6, r3 o15>A0 }
  L0: ld.w r9, p0, 20
{ A2: add r17, r6, r9 o0>A0 | A0: add r17, r6, r9 d0>A2 }
{ A0: add r6, r6, r4 d1>A2 | A2: add r6, r6, r4 o1>A0 }
  L0: lnop
  L0: ld.w r9, p0, 16
{ A2: add r18, r6, r9 o2>A0 | A0: add r18, r6, r9 d2>A2 }
{ A0: add r6, r6, r5 d3>A2 | A2: add r6, r6, r5 o3>A0 }
  L0: lnop
  L1: lnop
  L0: ld.w r9, p0, 20
{ A2: add r19, r6, r9 o4>A0 | A0: add r19, r6, r9 d4>A2 }
  L0: st.d r18, p7+=8
  L0: st.w r6, p7+=8

; STORE DATA AND BRANCH SOURCE FROM THE SAME PAIR
{ A0: add r20, r6, r2 d5>A2 | A2: add r20, r6, r2 o5>A0 }
  L0: lnop
  L1: lnop
  B: bnop
  L0: st.w r20, p7+=8
{ A0: sub r21, r20, r4 d6>A2 | A2: sub r21, r20, r4 o6>A0 }
  L0: lnop
  L1: lnop
  B: bnop
  B: csrw scratch, r21
  B: csrr r22, scratch
  L0: st.d r20, p7+=8 | L1: st.w r22, p7, 8

; ORIGINAL MARKED, THE DUPLICATE WRITES
{ A1: add r1, r0, 0x100 o7>A3 | A3: add r1, r0, 0x100 d7>A1 }
  B: csrw faultvec, r1
{ A0: add r6, r2, r4 d8>A2 | A2: add r6, r2, r4 o8>A0 }
  L0: lnop
  L1: lnop
  B: bnop
{ A1: add r23, r6, r3 o9>A3 | A3: add r23, r6, r3 d9>A1 }

; DUPLICATE MARKED, THE ORIGINAL WRITES
{ A1: add r1, r0, 0x1 o10>A3 | A3: add r1, r0, 0x1 d10>A1 }
  B: csrw faultvec, r1
{ A0: add r6, r3, r5 d11>A2 | A2: add r6, r3, r5 o11>A0 }
  L0: lnop
  L1: lnop
  B: bnop
{ A1: add r24, r6, r2 o12>A3 | A3: add r24, r6, r2 d12>A1 }
  B: csrw faultvec, r0
  L0: st.w r6, p7+=8 | L1: st.w r23, p7, 4
  L0: st.w r24, p7+=8

; END
  B: csrr r62, trfopen
  L0: st.w r62, p7+=8
  B: halt

.org TABLE
.word 0x00001234, 0x00000011
.word 0x7fff8001, 0xa5a50f0f
.word 0x0badcafe, 0x00c0ffee
