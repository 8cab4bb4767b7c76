.equ PARAM, 0x20000
.equ STAMPS, 0x20040

; Each timed loop runs a five-bundle body whose last bundle reads the FMA
; result of the first bundle (distance 4), of the third (distance 2) or of
; the fourth (distance 1), or reads a register no FMA writes. Every loop is
; a subroutine, called from one measuring loop three times: with the short
; count to warm the branch predictor, then with the long and the short count
; (r8 takes r7, r6, r7). Both measured runs go through the same code, so
; the cycles per iteration come out free of the fixed cost around the loop.

; SETUP
  L0: pseti p2, PARAM | L1: pseti p3, STAMPS
  L0: ld.d r6, p2, 0 | L1: ld.d r2, p2, 32
  L0: ld.d r4, p2, 40
  B: csrr r60, cycle

; INDEPENDENT
{ A0: add r8, r7, 0 o0>A1 | A1: add r8, r7, 0 d0>A0 | A2: add r9, r6, 0 o1>A3 | A3: add r9, r6, 0 d1>A2 }
  B: loop0 independent_runs, 3
; the LOOP in the subroutine reads r8 only after its write has committed
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: csrr r40, cycle
  B: call r63, independent
  B: csrr r41, cycle
{ A0: add r8, r9, 0 o0>A1 | A1: add r8, r9, 0 d0>A0 | A2: add r9, r7, 0 o1>A3 | A3: add r9, r7, 0 d1>A2 }
independent_runs:
  L0: st.d r40, p3+=8

; DISTANCE4
{ A0: add r8, r7, 0 o0>A1 | A1: add r8, r7, 0 d0>A0 | A2: add r9, r6, 0 o1>A3 | A3: add r9, r6, 0 d1>A2 }
  B: loop0 distance4_runs, 3
; the LOOP in the subroutine reads r8 only after its write has committed
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: csrr r40, cycle
  B: call r63, distance4
  B: csrr r41, cycle
{ A0: add r8, r9, 0 o0>A1 | A1: add r8, r9, 0 d0>A0 | A2: add r9, r7, 0 o1>A3 | A3: add r9, r7, 0 d1>A2 }
distance4_runs:
  L0: st.d r40, p3+=8

; DISTANCE2
{ A0: add r8, r7, 0 o0>A1 | A1: add r8, r7, 0 d0>A0 | A2: add r9, r6, 0 o1>A3 | A3: add r9, r6, 0 d1>A2 }
  B: loop0 distance2_runs, 3
; the LOOP in the subroutine reads r8 only after its write has committed
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: csrr r40, cycle
  B: call r63, distance2
  B: csrr r41, cycle
{ A0: add r8, r9, 0 o0>A1 | A1: add r8, r9, 0 d0>A0 | A2: add r9, r7, 0 o1>A3 | A3: add r9, r7, 0 d1>A2 }
distance2_runs:
  L0: st.d r40, p3+=8

; DISTANCE1
{ A0: add r8, r7, 0 o0>A1 | A1: add r8, r7, 0 d0>A0 | A2: add r9, r6, 0 o1>A3 | A3: add r9, r6, 0 d1>A2 }
  B: loop0 distance1_runs, 3
; the LOOP in the subroutine reads r8 only after its write has committed
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: csrr r40, cycle
  B: call r63, distance1
  B: csrr r41, cycle
{ A0: add r8, r9, 0 o0>A1 | A1: add r8, r9, 0 d0>A0 | A2: add r9, r7, 0 o1>A3 | A3: add r9, r7, 0 d1>A2 }
distance1_runs:
  L0: st.d r40, p3+=8

; END
  B: csrr r61, cycle
  L0: st.d r60, p2, 8
  B: halt

independent:
  B: loop1 independent_end, r8
{ A0: fmadd r10, r2, r3, r4 o0>A1 | A1: fmadd r10, r2, r3, r4 d0>A0 }
  B: bnop
{ A1: fmul r11, r2, r4 o0>A2 | A2: fmul r11, r2, r4 d0>A1 }
{ A2: fsub r12, r3, r2 o0>A0 | A0: fsub r12, r3, r2 d0>A2 }
independent_end:
{ A0: fadd r13, r5, r2 o0>A2 | A2: fadd r13, r5, r2 d0>A0 }
  B: jr r63

distance4:
  B: loop1 distance4_end, r8
{ A0: fmadd r10, r2, r3, r4 o0>A1 | A1: fmadd r10, r2, r3, r4 d0>A0 }
  B: bnop
{ A1: fmul r11, r2, r4 o0>A2 | A2: fmul r11, r2, r4 d0>A1 }
{ A2: fsub r12, r3, r2 o0>A0 | A0: fsub r12, r3, r2 d0>A2 }
distance4_end:
{ A0: fadd r13, r10, r2 o0>A2 | A2: fadd r13, r10, r2 d0>A0 }
  B: jr r63

distance2:
  B: loop1 distance2_end, r8
{ A0: fmadd r10, r2, r3, r4 o0>A1 | A1: fmadd r10, r2, r3, r4 d0>A0 }
  B: bnop
{ A1: fmul r11, r2, r4 o0>A2 | A2: fmul r11, r2, r4 d0>A1 }
{ A2: fsub r12, r3, r2 o0>A0 | A0: fsub r12, r3, r2 d0>A2 }
distance2_end:
{ A0: fadd r13, r11, r2 o0>A2 | A2: fadd r13, r11, r2 d0>A0 }
  B: jr r63

distance1:
  B: loop1 distance1_end, r8
{ A0: fmadd r10, r2, r3, r4 o0>A1 | A1: fmadd r10, r2, r3, r4 d0>A0 }
  B: bnop
{ A1: fmul r11, r2, r4 o0>A2 | A2: fmul r11, r2, r4 d0>A1 }
{ A2: fsub r12, r3, r2 o0>A0 | A0: fsub r12, r3, r2 d0>A2 }
distance1_end:
{ A0: fadd r13, r12, r2 o0>A2 | A2: fadd r13, r12, r2 d0>A0 }
  B: jr r63
