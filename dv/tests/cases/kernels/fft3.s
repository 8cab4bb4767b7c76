.equ PARAM, 0x20000
.equ X, 0x20100
.equ TWIDDLE, 0x20800
.equ Y, 0x21400

; Twiddle record per butterfly (32 bytes): W2, unused, W1, -jW1, W3, +jW3.
; M1 to M3 hold the byte distance of one, two and three quarters.

; MACHINE CHECKS STOP THE RUN
  L0: pseti p7, trap_stop
  L0: pget r47, p7
  B: csrw tvec, r47

; SETUP
  L0: pseti p2, PARAM | L1: pseti p0, X
  L0: pseti p1, Y | L1: pseti p3, TWIDDLE
  L0: ld.d r28, p2, 32 | L1: ld.w r30, p2, 40
  L0: ld.w r1, p2, 0
  L0: pset m1, r28 | L1: pset m2, r29
  L0: pset m3, r30
  L0: ld.w r3, p0+m1 | L1: ld.w r4, p0+m2
  L0: ld.w r5, p0+m3
  L0: ld.d r6, p3, 8 | L1: ld.d r8, p3, 16
  L0: ld.w r2, p0+=4 | L1: ld.w r10, p3+=32
  L0: ld.w r46, p2, 24
  B: csrw faultvec, r46

; TIMED KERNEL
  B: csrr r44, cycle
  B: loop0 butterfly_end, r1

; SCALE BY 1/4
{ A0: sra2 r11, r2, 2 o0>A1
  A1: sra2 r11, r2, 2 d0>A0
  A2: sra2 r12, r3, 2 o0>A3
  A3: sra2 r12, r3, 2 d0>A2 }
{ A0: sra2 r13, r4, 2 o0>A1
  A1: sra2 r13, r4, 2 d0>A0
  A2: sra2 r14, r5, 2 o0>A3
  A3: sra2 r14, r5, 2 d0>A2 }

; SUMS AND DIFFERENCES
; The quarters lie in one bank, so their loads keep to one a bundle.
{ A0: adds2 r15, r11, r13 o0>A1
  A1: adds2 r15, r11, r13 d0>A0
  A2: adds2 r16, r12, r14 o0>A3
  A3: adds2 r16, r12, r14 d0>A2
  L0: ld.w r3, p0+m1 }
{ A0: subs2 r17, r11, r13 o0>A1
  A1: subs2 r17, r11, r13 d0>A0
  A2: subs2 r18, r12, r14 o0>A3
  A3: subs2 r18, r12, r14 d0>A2
  L1: ld.w r4, p0+m2 }
{ A0: subs2 r20, r15, r16 o0>A1
  A1: subs2 r20, r15, r16 d0>A0
  A2: adds2 r19, r15, r16 o0>A3
  A3: adds2 r19, r15, r16 d0>A2
  L2: ld.w r5, p0+m3 }

; TWIDDLES
; CMULQ keeps both lanes of its slot for two cycles, so each slot gets one
; every other bundle.
{ A0: cmulq r21, r17, r6 o0>A1
  A1: cmulq r21, r17, r6 d0>A0
  A2: cmulq r23, r20, r10 o0>A3
  A3: cmulq r23, r20, r10 d0>A2 }
  L0: ld.w r2, p0+=4
{ A0: cmulq r22, r18, r7 o0>A1
  A1: cmulq r22, r18, r7 d0>A0
  A2: cmulq r24, r17, r8 o0>A3
  A3: cmulq r24, r17, r8 d0>A2 }
  L1: st.w r23, p1+m2
{ A0: cmulq r25, r18, r9 o0>A1
  A1: cmulq r25, r18, r9 d0>A0 }

; The next butterfly's three twiddle loads share one bundle on three banks,
; the last one stepping the table, and the three stores of the outputs that
; remain share the last bundle.
{ A2: adds2 r26, r21, r22 o0>A3
  A3: adds2 r26, r21, r22 d0>A2
  L0: ld.d r6, p3, 8
  L1: ld.d r8, p3, 16
  L2: ld.w r10, p3+=32 }
{ A0: adds2 r27, r24, r25 o0>A1
  A1: adds2 r27, r24, r25 d0>A0 }
butterfly_end:
  L0: st.w r27, p1+m3 | L1: st.w r26, p1+m1 | L2: st.w r19, p1+=4

  B: csrr r45, cycle
  L0: st.d r44, p2, 8
  B: halt

trap_stop:
  B: halt
