.equ OUT, 0x20000
.equ TABLE, 0x21000

; OPERANDS
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0+=16 | L1: ld.d r4, p0, 8

; SATURATION SETS THE STICKY FLAG
  B: csrr r10, flags
{ A0: adds r20, r2, r2 o0>A1 | A1: adds r20, r2, r2 d0>A0 }
  B: csrr r11, flags
{ A2: add r21, r2, r3 o1>A3 | A3: add r21, r2, r3 d1>A2 }
  B: csrr r12, flags
  L0: st.d r10, p7+=16 | L1: st.w r12, p7, 8

; CSRW FLAGS IS ORED WITH ITS OWN BUNDLE
{ A0: abss r22, r4 o2>A2 | A2: abss r22, r4 d2>A0 | B: csrw flags, r0 }
  B: csrr r13, flags
  B: csrw flags, r0
  B: csrr r14, flags
  L0: st.w r13, p7+=8 | L1: st.w r14, p7, 4

; A SPLIT ORIGINAL SETS NOTHING, ITS DUPLICATE DOES
  A1: mul2q r23, r4, r4 o3>A2
  B: csrr r15, flags
  A2: mul2q r23, r4, r4 d3>A1
  B: csrr r16, flags
  L0: st.w r15, p7+=8 | L1: st.w r16, p7, 4 | B: csrw flags, r0

; EVERY SATURATING OPCODE
{ A0: subs r24, r4, r2 o4>A1 | A1: subs r24, r4, r2 d4>A0 }
  B: csrr r30, flags
  B: csrw flags, r0
{ A2: adds2 r25, r5, r5 o5>A3 | A3: adds2 r25, r5, r5 d5>A2 }
  B: csrr r31, flags
  B: csrw flags, r0
{ A1: subs2 r26, r5, r2 o6>A0 | A0: subs2 r26, r5, r2 d6>A1 }
  B: csrr r32, flags
  B: csrw flags, r0
{ A3: slls r27, r3, 31 o7>A0 | A0: slls r27, r3, 31 d7>A3 }
  B: csrr r33, flags
  B: csrw flags, r0
{ A2: slls2 r28, r5, 4 o8>A1 | A1: slls2 r28, r5, 4 d8>A2 }
  B: csrr r34, flags
  B: csrw flags, r0
{ A0: cmulq r29, r4, r4 o9>A3 | A3: cmulq r29, r4, r4 d9>A0 }
  B: csrr r35, flags
  B: csrw flags, r0
{ A1: mul32 r36, r4, r4 q31 o10>A2 | A2: mul32 r36, r4, r4 q31 d10>A1 }
  B: csrr r37, flags
  B: csrw flags, r0
{ A0: accw a0, r2 zero o11>A1 | A1: accw a0, r2 zero d11>A0 }
{ A0: mac32 a0, r2, r2 o12>A1 | A1: mac32 a0, r2, r2 d12>A0 }
{ A0: mac32 a0, r2, r2 o12>A1 | A1: mac32 a0, r2, r2 d12>A0 }
{ A0: mac32 a0, r2, r2 o12>A1 | A1: mac32 a0, r2, r2 d12>A0 }
  B: csrr r38, flags
  B: csrw flags, r0
{ A2: extr r39, a0, 0 sat=1 o13>A3 | A3: extr r39, a0, 0 sat=1 d13>A2 }
  B: csrr r40, flags
  B: csrw flags, r0
{ A2: extr r41, a0, 8 sat=2 o14>A3 | A3: extr r41, a0, 8 sat=2 d14>A2 }
  B: csrr r42, flags
  B: csrw flags, r0
{ A2: extr r43, a0, 8 o15>A3 | A3: extr r43, a0, 8 d15>A2 }
  B: csrr r44, flags
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.w r44, p7+=8
  B: halt

.org TABLE
.word 0x7fffffff, 0x00000003
.word 0x80000000, 0x7fff8000
