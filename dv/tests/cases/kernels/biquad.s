.equ PARAM, 0x20000
.equ COEF, 0x20040
.equ IN, 0x20100
.equ OUT, 0x20800

; Four biquad sections in transposed direct form II, one sample per pass:
;   y = b0 x + s1, s1 = b1 x + s2 - a1 y, s2 = b2 x - a2 y
; Registers: section k has b0, b1, b2, a1, a2 in r(32 + 5k) to r(36 + 5k),
; s1 and s2 in r(16 + 2k) and r(17 + 2k), y in r(24 + k), b1 x + s2 in
; r(8 + k) and b2 x in r(12 + k). x is r2.

; MACHINE CHECKS STOP THE RUN
  L0: pseti p7, trap_stop
  L0: pget r59, p7
  B: csrw tvec, r59

; SETUP
  L0: pseti p2, PARAM | L1: pseti p3, COEF
  L0: pseti p0, IN | L1: pseti p1, OUT
  L0: ld.w r1, p2, 0 | L1: ld.w r58, p2, 24
  L0: ld.d r32, p3, 0 | L1: ld.d r34, p3, 8
  L0: ld.d r36, p3, 16 | L1: ld.d r38, p3, 24
  L0: ld.d r40, p3, 32 | L1: ld.d r42, p3, 40
  L0: ld.d r44, p3, 48 | L1: ld.d r46, p3, 56
  L0: ld.d r48, p3, 64 | L1: ld.d r50, p3, 72
  B: csrw faultvec, r58

; TIMED KERNEL
  B: csrr r60, cycle
  B: loop0 sample_end, r1
  L0: ld.w r2, p0+=4
; SECTION 0
{ A0: fmadd r24, r32, r2, r16 o0>A1 | A1: fmadd r24, r32, r2, r16 d0>A0
  A2: fmadd r8, r33, r2, r17 o1>A0 }
{ A0: fmadd r8, r33, r2, r17 d1>A2
  A1: fmul r12, r34, r2 o0>A2 | A2: fmul r12, r34, r2 d0>A1 }
{ A0: fnmsub r16, r35, r24, r8 o0>A1 | A1: fnmsub r16, r35, r24, r8 d0>A0 }
{ A1: fnmsub r17, r36, r24, r12 o0>A2 | A2: fnmsub r17, r36, r24, r12 d0>A1 }
; SECTION 1
{ A0: fmadd r25, r37, r24, r18 o0>A1 | A1: fmadd r25, r37, r24, r18 d0>A0
  A2: fmadd r9, r38, r24, r19 o2>A0 }
{ A0: fmadd r9, r38, r24, r19 d2>A2
  A1: fmul r13, r39, r24 o0>A2 | A2: fmul r13, r39, r24 d0>A1 }
{ A0: fnmsub r18, r40, r25, r9 o0>A1 | A1: fnmsub r18, r40, r25, r9 d0>A0 }
{ A1: fnmsub r19, r41, r25, r13 o0>A2 | A2: fnmsub r19, r41, r25, r13 d0>A1 }
; SECTION 2
{ A0: fmadd r26, r42, r25, r20 o0>A1 | A1: fmadd r26, r42, r25, r20 d0>A0
  A2: fmadd r10, r43, r25, r21 o3>A0 }
{ A0: fmadd r10, r43, r25, r21 d3>A2
  A1: fmul r14, r44, r25 o0>A2 | A2: fmul r14, r44, r25 d0>A1 }
{ A0: fnmsub r20, r45, r26, r10 o0>A1 | A1: fnmsub r20, r45, r26, r10 d0>A0 }
{ A1: fnmsub r21, r46, r26, r14 o0>A2 | A2: fnmsub r21, r46, r26, r14 d0>A1 }
; SECTION 3
{ A0: fmadd r27, r47, r26, r22 o0>A1 | A1: fmadd r27, r47, r26, r22 d0>A0
  A2: fmadd r11, r48, r26, r23 o4>A0 }
{ A0: fmadd r11, r48, r26, r23 d4>A2
  A1: fmul r15, r49, r26 o0>A2 | A2: fmul r15, r49, r26 d0>A1 }
{ A0: fnmsub r22, r50, r27, r11 o0>A1 | A1: fnmsub r22, r50, r27, r11 d0>A0 }
sample_end:
{ A1: fnmsub r23, r51, r27, r15 o0>A2 | A2: fnmsub r23, r51, r27, r15 d0>A1 | L0: st.w r27, p1+=4 }

; END
  B: csrr r61, cycle
  L0: st.d r60, p2, 8 | L1: st.d r16, p1, 0
  L0: st.d r18, p1, 8 | L1: st.d r20, p1, 16
  L0: st.d r22, p1, 24
  B: halt

trap_stop:
  B: halt
