.equ PARAM, 0x20000
.equ COEF, 0x20040
.equ X, 0x20180
.equ OUT, 0x24420

; POINTERS AND COUNT
  L0: pseti p2, PARAM | L1: pseti p3, COEF
  L0: pseti p0, X | L1: pseti p1, OUT - 32
  L0: ld.w r1, p2, 0 | L1: ld.w r18, p2, 24

; MACHINE CHECKS STOP THE RUN
  L0: pseti p7, trap_stop
  L0: pget r19, p7
  B: csrw tvec, r19

; COEFFICIENTS IN r32 TO r63
  L0: ld.d r32, p3, 0 | L1: ld.d r34, p3, 8
  L0: ld.d r36, p3, 16 | L1: ld.d r38, p3, 24
  L0: ld.d r40, p3, 32 | L1: ld.d r42, p3, 40
  L0: ld.d r44, p3, 48 | L1: ld.d r46, p3, 56
  L0: ld.d r48, p3, 64 | L1: ld.d r50, p3, 72
  L0: ld.d r52, p3, 80 | L1: ld.d r54, p3, 88
  L0: ld.d r56, p3, 96 | L1: ld.d r58, p3, 104
  L0: ld.d r60, p3, 112 | L1: ld.d r62, p3, 120

; OUTPUT REGISTERS FROM THE ZERO HISTORY, FIRST FOUR SAMPLES
  L0: ld.d r24, p0, -128 | L1: ld.d r26, p0, -120
  L0: ld.d r28, p0, -112 | L1: ld.d r30, p0, -104
  L0: ld.d r10, p0+=16
  L0: ld.d r12, p0, -8

  B: csrw faultvec, r18

; TIMED KERNEL
  B: csrr r16, bankstall
  B: csrr r14, cycle
  B: loop0 group_end, r1

; TAP 0
{ A0: cmacr a0, r10, r32 zero o0>A1
  A1: cmacr a0, r10, r32 zero d0>A0
  A2: cmaci a1, r10, r32 zero o1>A3
  A3: cmaci a1, r10, r32 zero d1>A2
  L1: st.d r24, p1+=32 }
{ A0: cmacr a2, r11, r32 zero o0>A1
  A1: cmacr a2, r11, r32 zero d0>A0
  A2: cmaci a3, r11, r32 zero o1>A3
  A3: cmaci a3, r11, r32 zero d1>A2
  L0: ld.d r8, p0, -24
  L1: st.d r26, p1, -24 }
{ A0: cmacr a4, r12, r32 zero o0>A1
  A1: cmacr a4, r12, r32 zero d0>A0
  A2: cmaci a5, r12, r32 zero o1>A3
  A3: cmaci a5, r12, r32 zero d1>A2
  L1: st.d r28, p1, -16 }
{ A0: cmacr a6, r13, r32 zero o0>A1
  A1: cmacr a6, r13, r32 zero d0>A0
  A2: cmaci a7, r13, r32 zero o1>A3
  A3: cmaci a7, r13, r32 zero d1>A2
  L1: st.d r30, p1, -8 }
; TAP 1
{ A0: cmacr a0, r9, r33 o0>A1
  A1: cmacr a0, r9, r33 d0>A0
  A2: cmaci a1, r9, r33 o1>A3
  A3: cmaci a1, r9, r33 d1>A2 }
{ A0: cmacr a2, r10, r33 o0>A1
  A1: cmacr a2, r10, r33 d0>A0
  A2: cmaci a3, r10, r33 o1>A3
  A3: cmaci a3, r10, r33 d1>A2 }
{ A0: cmacr a4, r11, r33 o0>A1
  A1: cmacr a4, r11, r33 d0>A0
  A2: cmaci a5, r11, r33 o1>A3
  A3: cmaci a5, r11, r33 d1>A2 }
{ A0: cmacr a6, r12, r33 o0>A1
  A1: cmacr a6, r12, r33 d0>A0
  A2: cmaci a7, r12, r33 o1>A3
  A3: cmaci a7, r12, r33 d1>A2 }
; TAP 2
{ A0: cmacr a0, r8, r34 o0>A1
  A1: cmacr a0, r8, r34 d0>A0
  A2: cmaci a1, r8, r34 o1>A3
  A3: cmaci a1, r8, r34 d1>A2 }
{ A0: cmacr a2, r9, r34 o0>A1
  A1: cmacr a2, r9, r34 d0>A0
  A2: cmaci a3, r9, r34 o1>A3
  A3: cmaci a3, r9, r34 d1>A2
  L0: ld.d r6, p0, -32 }
{ A0: cmacr a4, r10, r34 o0>A1
  A1: cmacr a4, r10, r34 d0>A0
  A2: cmaci a5, r10, r34 o1>A3
  A3: cmaci a5, r10, r34 d1>A2 }
{ A0: cmacr a6, r11, r34 o0>A1
  A1: cmacr a6, r11, r34 d0>A0
  A2: cmaci a7, r11, r34 o1>A3
  A3: cmaci a7, r11, r34 d1>A2 }
; TAP 3
{ A0: cmacr a0, r7, r35 o0>A1
  A1: cmacr a0, r7, r35 d0>A0
  A2: cmaci a1, r7, r35 o1>A3
  A3: cmaci a1, r7, r35 d1>A2 }
{ A0: cmacr a2, r8, r35 o0>A1
  A1: cmacr a2, r8, r35 d0>A0
  A2: cmaci a3, r8, r35 o1>A3
  A3: cmaci a3, r8, r35 d1>A2 }
{ A0: cmacr a4, r9, r35 o0>A1
  A1: cmacr a4, r9, r35 d0>A0
  A2: cmaci a5, r9, r35 o1>A3
  A3: cmaci a5, r9, r35 d1>A2 }
{ A0: cmacr a6, r10, r35 o0>A1
  A1: cmacr a6, r10, r35 d0>A0
  A2: cmaci a7, r10, r35 o1>A3
  A3: cmaci a7, r10, r35 d1>A2 }
; TAP 4
{ A0: cmacr a0, r6, r36 o0>A1
  A1: cmacr a0, r6, r36 d0>A0
  A2: cmaci a1, r6, r36 o1>A3
  A3: cmaci a1, r6, r36 d1>A2 }
{ A0: cmacr a2, r7, r36 o0>A1
  A1: cmacr a2, r7, r36 d0>A0
  A2: cmaci a3, r7, r36 o1>A3
  A3: cmaci a3, r7, r36 d1>A2
  L0: ld.d r4, p0, -40 }
{ A0: cmacr a4, r8, r36 o0>A1
  A1: cmacr a4, r8, r36 d0>A0
  A2: cmaci a5, r8, r36 o1>A3
  A3: cmaci a5, r8, r36 d1>A2 }
{ A0: cmacr a6, r9, r36 o0>A1
  A1: cmacr a6, r9, r36 d0>A0
  A2: cmaci a7, r9, r36 o1>A3
  A3: cmaci a7, r9, r36 d1>A2 }
; TAP 5
{ A0: cmacr a0, r5, r37 o0>A1
  A1: cmacr a0, r5, r37 d0>A0
  A2: cmaci a1, r5, r37 o1>A3
  A3: cmaci a1, r5, r37 d1>A2 }
{ A0: cmacr a2, r6, r37 o0>A1
  A1: cmacr a2, r6, r37 d0>A0
  A2: cmaci a3, r6, r37 o1>A3
  A3: cmaci a3, r6, r37 d1>A2 }
{ A0: cmacr a4, r7, r37 o0>A1
  A1: cmacr a4, r7, r37 d0>A0
  A2: cmaci a5, r7, r37 o1>A3
  A3: cmaci a5, r7, r37 d1>A2 }
{ A0: cmacr a6, r8, r37 o0>A1
  A1: cmacr a6, r8, r37 d0>A0
  A2: cmaci a7, r8, r37 o1>A3
  A3: cmaci a7, r8, r37 d1>A2 }
; TAP 6
{ A0: cmacr a0, r4, r38 o0>A1
  A1: cmacr a0, r4, r38 d0>A0
  A2: cmaci a1, r4, r38 o1>A3
  A3: cmaci a1, r4, r38 d1>A2 }
{ A0: cmacr a2, r5, r38 o0>A1
  A1: cmacr a2, r5, r38 d0>A0
  A2: cmaci a3, r5, r38 o1>A3
  A3: cmaci a3, r5, r38 d1>A2
  L0: ld.d r2, p0, -48 }
{ A0: cmacr a4, r6, r38 o0>A1
  A1: cmacr a4, r6, r38 d0>A0
  A2: cmaci a5, r6, r38 o1>A3
  A3: cmaci a5, r6, r38 d1>A2 }
{ A0: cmacr a6, r7, r38 o0>A1
  A1: cmacr a6, r7, r38 d0>A0
  A2: cmaci a7, r7, r38 o1>A3
  A3: cmaci a7, r7, r38 d1>A2 }
; TAP 7
{ A0: cmacr a0, r3, r39 o0>A1
  A1: cmacr a0, r3, r39 d0>A0
  A2: cmaci a1, r3, r39 o1>A3
  A3: cmaci a1, r3, r39 d1>A2 }
{ A0: cmacr a2, r4, r39 o0>A1
  A1: cmacr a2, r4, r39 d0>A0
  A2: cmaci a3, r4, r39 o1>A3
  A3: cmaci a3, r4, r39 d1>A2 }
{ A0: cmacr a4, r5, r39 o0>A1
  A1: cmacr a4, r5, r39 d0>A0
  A2: cmaci a5, r5, r39 o1>A3
  A3: cmaci a5, r5, r39 d1>A2 }
{ A0: cmacr a6, r6, r39 o0>A1
  A1: cmacr a6, r6, r39 d0>A0
  A2: cmaci a7, r6, r39 o1>A3
  A3: cmaci a7, r6, r39 d1>A2 }
; TAP 8
{ A0: cmacr a0, r2, r40 o0>A1
  A1: cmacr a0, r2, r40 d0>A0
  A2: cmaci a1, r2, r40 o1>A3
  A3: cmaci a1, r2, r40 d1>A2 }
{ A0: cmacr a2, r3, r40 o0>A1
  A1: cmacr a2, r3, r40 d0>A0
  A2: cmaci a3, r3, r40 o1>A3
  A3: cmaci a3, r3, r40 d1>A2
  L0: ld.d r12, p0, -56 }
{ A0: cmacr a4, r4, r40 o0>A1
  A1: cmacr a4, r4, r40 d0>A0
  A2: cmaci a5, r4, r40 o1>A3
  A3: cmaci a5, r4, r40 d1>A2 }
{ A0: cmacr a6, r5, r40 o0>A1
  A1: cmacr a6, r5, r40 d0>A0
  A2: cmaci a7, r5, r40 o1>A3
  A3: cmaci a7, r5, r40 d1>A2 }
; TAP 9
{ A0: cmacr a0, r13, r41 o0>A1
  A1: cmacr a0, r13, r41 d0>A0
  A2: cmaci a1, r13, r41 o1>A3
  A3: cmaci a1, r13, r41 d1>A2 }
{ A0: cmacr a2, r2, r41 o0>A1
  A1: cmacr a2, r2, r41 d0>A0
  A2: cmaci a3, r2, r41 o1>A3
  A3: cmaci a3, r2, r41 d1>A2 }
{ A0: cmacr a4, r3, r41 o0>A1
  A1: cmacr a4, r3, r41 d0>A0
  A2: cmaci a5, r3, r41 o1>A3
  A3: cmaci a5, r3, r41 d1>A2 }
{ A0: cmacr a6, r4, r41 o0>A1
  A1: cmacr a6, r4, r41 d0>A0
  A2: cmaci a7, r4, r41 o1>A3
  A3: cmaci a7, r4, r41 d1>A2 }
; TAP 10
{ A0: cmacr a0, r12, r42 o0>A1
  A1: cmacr a0, r12, r42 d0>A0
  A2: cmaci a1, r12, r42 o1>A3
  A3: cmaci a1, r12, r42 d1>A2 }
{ A0: cmacr a2, r13, r42 o0>A1
  A1: cmacr a2, r13, r42 d0>A0
  A2: cmaci a3, r13, r42 o1>A3
  A3: cmaci a3, r13, r42 d1>A2
  L0: ld.d r10, p0, -64 }
{ A0: cmacr a4, r2, r42 o0>A1
  A1: cmacr a4, r2, r42 d0>A0
  A2: cmaci a5, r2, r42 o1>A3
  A3: cmaci a5, r2, r42 d1>A2 }
{ A0: cmacr a6, r3, r42 o0>A1
  A1: cmacr a6, r3, r42 d0>A0
  A2: cmaci a7, r3, r42 o1>A3
  A3: cmaci a7, r3, r42 d1>A2 }
; TAP 11
{ A0: cmacr a0, r11, r43 o0>A1
  A1: cmacr a0, r11, r43 d0>A0
  A2: cmaci a1, r11, r43 o1>A3
  A3: cmaci a1, r11, r43 d1>A2 }
{ A0: cmacr a2, r12, r43 o0>A1
  A1: cmacr a2, r12, r43 d0>A0
  A2: cmaci a3, r12, r43 o1>A3
  A3: cmaci a3, r12, r43 d1>A2 }
{ A0: cmacr a4, r13, r43 o0>A1
  A1: cmacr a4, r13, r43 d0>A0
  A2: cmaci a5, r13, r43 o1>A3
  A3: cmaci a5, r13, r43 d1>A2 }
{ A0: cmacr a6, r2, r43 o0>A1
  A1: cmacr a6, r2, r43 d0>A0
  A2: cmaci a7, r2, r43 o1>A3
  A3: cmaci a7, r2, r43 d1>A2 }
; TAP 12
{ A0: cmacr a0, r10, r44 o0>A1
  A1: cmacr a0, r10, r44 d0>A0
  A2: cmaci a1, r10, r44 o1>A3
  A3: cmaci a1, r10, r44 d1>A2 }
{ A0: cmacr a2, r11, r44 o0>A1
  A1: cmacr a2, r11, r44 d0>A0
  A2: cmaci a3, r11, r44 o1>A3
  A3: cmaci a3, r11, r44 d1>A2
  L0: ld.d r8, p0, -72 }
{ A0: cmacr a4, r12, r44 o0>A1
  A1: cmacr a4, r12, r44 d0>A0
  A2: cmaci a5, r12, r44 o1>A3
  A3: cmaci a5, r12, r44 d1>A2 }
{ A0: cmacr a6, r13, r44 o0>A1
  A1: cmacr a6, r13, r44 d0>A0
  A2: cmaci a7, r13, r44 o1>A3
  A3: cmaci a7, r13, r44 d1>A2 }
; TAP 13
{ A0: cmacr a0, r9, r45 o0>A1
  A1: cmacr a0, r9, r45 d0>A0
  A2: cmaci a1, r9, r45 o1>A3
  A3: cmaci a1, r9, r45 d1>A2 }
{ A0: cmacr a2, r10, r45 o0>A1
  A1: cmacr a2, r10, r45 d0>A0
  A2: cmaci a3, r10, r45 o1>A3
  A3: cmaci a3, r10, r45 d1>A2 }
{ A0: cmacr a4, r11, r45 o0>A1
  A1: cmacr a4, r11, r45 d0>A0
  A2: cmaci a5, r11, r45 o1>A3
  A3: cmaci a5, r11, r45 d1>A2 }
{ A0: cmacr a6, r12, r45 o0>A1
  A1: cmacr a6, r12, r45 d0>A0
  A2: cmaci a7, r12, r45 o1>A3
  A3: cmaci a7, r12, r45 d1>A2 }
; TAP 14
{ A0: cmacr a0, r8, r46 o0>A1
  A1: cmacr a0, r8, r46 d0>A0
  A2: cmaci a1, r8, r46 o1>A3
  A3: cmaci a1, r8, r46 d1>A2 }
{ A0: cmacr a2, r9, r46 o0>A1
  A1: cmacr a2, r9, r46 d0>A0
  A2: cmaci a3, r9, r46 o1>A3
  A3: cmaci a3, r9, r46 d1>A2
  L0: ld.d r6, p0, -80 }
{ A0: cmacr a4, r10, r46 o0>A1
  A1: cmacr a4, r10, r46 d0>A0
  A2: cmaci a5, r10, r46 o1>A3
  A3: cmaci a5, r10, r46 d1>A2 }
{ A0: cmacr a6, r11, r46 o0>A1
  A1: cmacr a6, r11, r46 d0>A0
  A2: cmaci a7, r11, r46 o1>A3
  A3: cmaci a7, r11, r46 d1>A2 }
; TAP 15
{ A0: cmacr a0, r7, r47 o0>A1
  A1: cmacr a0, r7, r47 d0>A0
  A2: cmaci a1, r7, r47 o1>A3
  A3: cmaci a1, r7, r47 d1>A2 }
{ A0: cmacr a2, r8, r47 o0>A1
  A1: cmacr a2, r8, r47 d0>A0
  A2: cmaci a3, r8, r47 o1>A3
  A3: cmaci a3, r8, r47 d1>A2 }
{ A0: cmacr a4, r9, r47 o0>A1
  A1: cmacr a4, r9, r47 d0>A0
  A2: cmaci a5, r9, r47 o1>A3
  A3: cmaci a5, r9, r47 d1>A2 }
{ A0: cmacr a6, r10, r47 o0>A1
  A1: cmacr a6, r10, r47 d0>A0
  A2: cmaci a7, r10, r47 o1>A3
  A3: cmaci a7, r10, r47 d1>A2 }
; TAP 16
{ A0: cmacr a0, r6, r48 o0>A1
  A1: cmacr a0, r6, r48 d0>A0
  A2: cmaci a1, r6, r48 o1>A3
  A3: cmaci a1, r6, r48 d1>A2 }
{ A0: cmacr a2, r7, r48 o0>A1
  A1: cmacr a2, r7, r48 d0>A0
  A2: cmaci a3, r7, r48 o1>A3
  A3: cmaci a3, r7, r48 d1>A2
  L0: ld.d r4, p0, -88 }
{ A0: cmacr a4, r8, r48 o0>A1
  A1: cmacr a4, r8, r48 d0>A0
  A2: cmaci a5, r8, r48 o1>A3
  A3: cmaci a5, r8, r48 d1>A2 }
{ A0: cmacr a6, r9, r48 o0>A1
  A1: cmacr a6, r9, r48 d0>A0
  A2: cmaci a7, r9, r48 o1>A3
  A3: cmaci a7, r9, r48 d1>A2 }
; TAP 17
{ A0: cmacr a0, r5, r49 o0>A1
  A1: cmacr a0, r5, r49 d0>A0
  A2: cmaci a1, r5, r49 o1>A3
  A3: cmaci a1, r5, r49 d1>A2 }
{ A0: cmacr a2, r6, r49 o0>A1
  A1: cmacr a2, r6, r49 d0>A0
  A2: cmaci a3, r6, r49 o1>A3
  A3: cmaci a3, r6, r49 d1>A2 }
{ A0: cmacr a4, r7, r49 o0>A1
  A1: cmacr a4, r7, r49 d0>A0
  A2: cmaci a5, r7, r49 o1>A3
  A3: cmaci a5, r7, r49 d1>A2 }
{ A0: cmacr a6, r8, r49 o0>A1
  A1: cmacr a6, r8, r49 d0>A0
  A2: cmaci a7, r8, r49 o1>A3
  A3: cmaci a7, r8, r49 d1>A2 }
; TAP 18
{ A0: cmacr a0, r4, r50 o0>A1
  A1: cmacr a0, r4, r50 d0>A0
  A2: cmaci a1, r4, r50 o1>A3
  A3: cmaci a1, r4, r50 d1>A2 }
{ A0: cmacr a2, r5, r50 o0>A1
  A1: cmacr a2, r5, r50 d0>A0
  A2: cmaci a3, r5, r50 o1>A3
  A3: cmaci a3, r5, r50 d1>A2
  L0: ld.d r2, p0, -96 }
{ A0: cmacr a4, r6, r50 o0>A1
  A1: cmacr a4, r6, r50 d0>A0
  A2: cmaci a5, r6, r50 o1>A3
  A3: cmaci a5, r6, r50 d1>A2 }
{ A0: cmacr a6, r7, r50 o0>A1
  A1: cmacr a6, r7, r50 d0>A0
  A2: cmaci a7, r7, r50 o1>A3
  A3: cmaci a7, r7, r50 d1>A2 }
; TAP 19
{ A0: cmacr a0, r3, r51 o0>A1
  A1: cmacr a0, r3, r51 d0>A0
  A2: cmaci a1, r3, r51 o1>A3
  A3: cmaci a1, r3, r51 d1>A2 }
{ A0: cmacr a2, r4, r51 o0>A1
  A1: cmacr a2, r4, r51 d0>A0
  A2: cmaci a3, r4, r51 o1>A3
  A3: cmaci a3, r4, r51 d1>A2 }
{ A0: cmacr a4, r5, r51 o0>A1
  A1: cmacr a4, r5, r51 d0>A0
  A2: cmaci a5, r5, r51 o1>A3
  A3: cmaci a5, r5, r51 d1>A2 }
{ A0: cmacr a6, r6, r51 o0>A1
  A1: cmacr a6, r6, r51 d0>A0
  A2: cmaci a7, r6, r51 o1>A3
  A3: cmaci a7, r6, r51 d1>A2 }
; TAP 20
{ A0: cmacr a0, r2, r52 o0>A1
  A1: cmacr a0, r2, r52 d0>A0
  A2: cmaci a1, r2, r52 o1>A3
  A3: cmaci a1, r2, r52 d1>A2 }
{ A0: cmacr a2, r3, r52 o0>A1
  A1: cmacr a2, r3, r52 d0>A0
  A2: cmaci a3, r3, r52 o1>A3
  A3: cmaci a3, r3, r52 d1>A2
  L0: ld.d r12, p0, -104 }
{ A0: cmacr a4, r4, r52 o0>A1
  A1: cmacr a4, r4, r52 d0>A0
  A2: cmaci a5, r4, r52 o1>A3
  A3: cmaci a5, r4, r52 d1>A2 }
{ A0: cmacr a6, r5, r52 o0>A1
  A1: cmacr a6, r5, r52 d0>A0
  A2: cmaci a7, r5, r52 o1>A3
  A3: cmaci a7, r5, r52 d1>A2 }
; TAP 21
{ A0: cmacr a0, r13, r53 o0>A1
  A1: cmacr a0, r13, r53 d0>A0
  A2: cmaci a1, r13, r53 o1>A3
  A3: cmaci a1, r13, r53 d1>A2 }
{ A0: cmacr a2, r2, r53 o0>A1
  A1: cmacr a2, r2, r53 d0>A0
  A2: cmaci a3, r2, r53 o1>A3
  A3: cmaci a3, r2, r53 d1>A2 }
{ A0: cmacr a4, r3, r53 o0>A1
  A1: cmacr a4, r3, r53 d0>A0
  A2: cmaci a5, r3, r53 o1>A3
  A3: cmaci a5, r3, r53 d1>A2 }
{ A0: cmacr a6, r4, r53 o0>A1
  A1: cmacr a6, r4, r53 d0>A0
  A2: cmaci a7, r4, r53 o1>A3
  A3: cmaci a7, r4, r53 d1>A2 }
; TAP 22
{ A0: cmacr a0, r12, r54 o0>A1
  A1: cmacr a0, r12, r54 d0>A0
  A2: cmaci a1, r12, r54 o1>A3
  A3: cmaci a1, r12, r54 d1>A2 }
{ A0: cmacr a2, r13, r54 o0>A1
  A1: cmacr a2, r13, r54 d0>A0
  A2: cmaci a3, r13, r54 o1>A3
  A3: cmaci a3, r13, r54 d1>A2
  L0: ld.d r10, p0, -112 }
{ A0: cmacr a4, r2, r54 o0>A1
  A1: cmacr a4, r2, r54 d0>A0
  A2: cmaci a5, r2, r54 o1>A3
  A3: cmaci a5, r2, r54 d1>A2 }
{ A0: cmacr a6, r3, r54 o0>A1
  A1: cmacr a6, r3, r54 d0>A0
  A2: cmaci a7, r3, r54 o1>A3
  A3: cmaci a7, r3, r54 d1>A2 }
; TAP 23
{ A0: cmacr a0, r11, r55 o0>A1
  A1: cmacr a0, r11, r55 d0>A0
  A2: cmaci a1, r11, r55 o1>A3
  A3: cmaci a1, r11, r55 d1>A2 }
{ A0: cmacr a2, r12, r55 o0>A1
  A1: cmacr a2, r12, r55 d0>A0
  A2: cmaci a3, r12, r55 o1>A3
  A3: cmaci a3, r12, r55 d1>A2 }
{ A0: cmacr a4, r13, r55 o0>A1
  A1: cmacr a4, r13, r55 d0>A0
  A2: cmaci a5, r13, r55 o1>A3
  A3: cmaci a5, r13, r55 d1>A2 }
{ A0: cmacr a6, r2, r55 o0>A1
  A1: cmacr a6, r2, r55 d0>A0
  A2: cmaci a7, r2, r55 o1>A3
  A3: cmaci a7, r2, r55 d1>A2 }
; TAP 24
{ A0: cmacr a0, r10, r56 o0>A1
  A1: cmacr a0, r10, r56 d0>A0
  A2: cmaci a1, r10, r56 o1>A3
  A3: cmaci a1, r10, r56 d1>A2 }
{ A0: cmacr a2, r11, r56 o0>A1
  A1: cmacr a2, r11, r56 d0>A0
  A2: cmaci a3, r11, r56 o1>A3
  A3: cmaci a3, r11, r56 d1>A2
  L0: ld.d r8, p0, -120 }
{ A0: cmacr a4, r12, r56 o0>A1
  A1: cmacr a4, r12, r56 d0>A0
  A2: cmaci a5, r12, r56 o1>A3
  A3: cmaci a5, r12, r56 d1>A2 }
{ A0: cmacr a6, r13, r56 o0>A1
  A1: cmacr a6, r13, r56 d0>A0
  A2: cmaci a7, r13, r56 o1>A3
  A3: cmaci a7, r13, r56 d1>A2 }
; TAP 25
{ A0: cmacr a0, r9, r57 o0>A1
  A1: cmacr a0, r9, r57 d0>A0
  A2: cmaci a1, r9, r57 o1>A3
  A3: cmaci a1, r9, r57 d1>A2 }
{ A0: cmacr a2, r10, r57 o0>A1
  A1: cmacr a2, r10, r57 d0>A0
  A2: cmaci a3, r10, r57 o1>A3
  A3: cmaci a3, r10, r57 d1>A2 }
{ A0: cmacr a4, r11, r57 o0>A1
  A1: cmacr a4, r11, r57 d0>A0
  A2: cmaci a5, r11, r57 o1>A3
  A3: cmaci a5, r11, r57 d1>A2 }
{ A0: cmacr a6, r12, r57 o0>A1
  A1: cmacr a6, r12, r57 d0>A0
  A2: cmaci a7, r12, r57 o1>A3
  A3: cmaci a7, r12, r57 d1>A2 }
; TAP 26
{ A0: cmacr a0, r8, r58 o0>A1
  A1: cmacr a0, r8, r58 d0>A0
  A2: cmaci a1, r8, r58 o1>A3
  A3: cmaci a1, r8, r58 d1>A2 }
{ A0: cmacr a2, r9, r58 o0>A1
  A1: cmacr a2, r9, r58 d0>A0
  A2: cmaci a3, r9, r58 o1>A3
  A3: cmaci a3, r9, r58 d1>A2
  L0: ld.d r6, p0, -128 }
{ A0: cmacr a4, r10, r58 o0>A1
  A1: cmacr a4, r10, r58 d0>A0
  A2: cmaci a5, r10, r58 o1>A3
  A3: cmaci a5, r10, r58 d1>A2 }
{ A0: cmacr a6, r11, r58 o0>A1
  A1: cmacr a6, r11, r58 d0>A0
  A2: cmaci a7, r11, r58 o1>A3
  A3: cmaci a7, r11, r58 d1>A2 }
; TAP 27
{ A0: cmacr a0, r7, r59 o0>A1
  A1: cmacr a0, r7, r59 d0>A0
  A2: cmaci a1, r7, r59 o1>A3
  A3: cmaci a1, r7, r59 d1>A2 }
{ A0: cmacr a2, r8, r59 o0>A1
  A1: cmacr a2, r8, r59 d0>A0
  A2: cmaci a3, r8, r59 o1>A3
  A3: cmaci a3, r8, r59 d1>A2 }
{ A0: cmacr a4, r9, r59 o0>A1
  A1: cmacr a4, r9, r59 d0>A0
  A2: cmaci a5, r9, r59 o1>A3
  A3: cmaci a5, r9, r59 d1>A2 }
{ A0: cmacr a6, r10, r59 o0>A1
  A1: cmacr a6, r10, r59 d0>A0
  A2: cmaci a7, r10, r59 o1>A3
  A3: cmaci a7, r10, r59 d1>A2 }
; TAP 28
{ A0: cmacr a0, r6, r60 o0>A1
  A1: cmacr a0, r6, r60 d0>A0
  A2: cmaci a1, r6, r60 o1>A3
  A3: cmaci a1, r6, r60 d1>A2 }
{ A0: cmacr a2, r7, r60 o0>A1
  A1: cmacr a2, r7, r60 d0>A0
  A2: cmaci a3, r7, r60 o1>A3
  A3: cmaci a3, r7, r60 d1>A2
  L0: ld.d r4, p0, -136 }
{ A0: cmacr a4, r8, r60 o0>A1
  A1: cmacr a4, r8, r60 d0>A0
  A2: cmaci a5, r8, r60 o1>A3
  A3: cmaci a5, r8, r60 d1>A2 }
{ A0: cmacr a6, r9, r60 o0>A1
  A1: cmacr a6, r9, r60 d0>A0
  A2: cmaci a7, r9, r60 o1>A3
  A3: cmaci a7, r9, r60 d1>A2 }
; TAP 29
{ A0: cmacr a0, r5, r61 o0>A1
  A1: cmacr a0, r5, r61 d0>A0
  A2: cmaci a1, r5, r61 o1>A3
  A3: cmaci a1, r5, r61 d1>A2 }
{ A0: cmacr a2, r6, r61 o0>A1
  A1: cmacr a2, r6, r61 d0>A0
  A2: cmaci a3, r6, r61 o1>A3
  A3: cmaci a3, r6, r61 d1>A2 }
{ A0: cmacr a4, r7, r61 o0>A1
  A1: cmacr a4, r7, r61 d0>A0
  A2: cmaci a5, r7, r61 o1>A3
  A3: cmaci a5, r7, r61 d1>A2 }
{ A0: cmacr a6, r8, r61 o0>A1
  A1: cmacr a6, r8, r61 d0>A0
  A2: cmaci a7, r8, r61 o1>A3
  A3: cmaci a7, r8, r61 d1>A2 }
; TAP 30
{ A0: cmacr a0, r4, r62 o0>A1
  A1: cmacr a0, r4, r62 d0>A0
  A2: cmaci a1, r4, r62 o1>A3
  A3: cmaci a1, r4, r62 d1>A2 }
{ A0: cmacr a2, r5, r62 o0>A1
  A1: cmacr a2, r5, r62 d0>A0
  A2: cmaci a3, r5, r62 o1>A3
  A3: cmaci a3, r5, r62 d1>A2
  L0: ld.d r2, p0, -144 }
{ A0: cmacr a4, r6, r62 o0>A1
  A1: cmacr a4, r6, r62 d0>A0
  A2: cmaci a5, r6, r62 o1>A3
  A3: cmaci a5, r6, r62 d1>A2 }
{ A0: cmacr a6, r7, r62 o0>A1
  A1: cmacr a6, r7, r62 d0>A0
  A2: cmaci a7, r7, r62 o1>A3
  A3: cmaci a7, r7, r62 d1>A2 }
; TAP 31
{ A0: cmacr a0, r3, r63 o0>A1
  A1: cmacr a0, r3, r63 d0>A0
  A2: cmaci a1, r3, r63 o1>A3
  A3: cmaci a1, r3, r63 d1>A2 }
{ A0: cmacr a2, r4, r63 o0>A1
  A1: cmacr a2, r4, r63 d0>A0
  A2: cmaci a3, r4, r63 o1>A3
  A3: cmaci a3, r4, r63 d1>A2 }
{ A0: cmacr a4, r5, r63 o0>A1
  A1: cmacr a4, r5, r63 d0>A0
  A2: cmaci a5, r5, r63 o1>A3
  A3: cmaci a5, r5, r63 d1>A2 }
{ A0: cmacr a6, r6, r63 o0>A1
  A1: cmacr a6, r6, r63 d0>A0
  A2: cmaci a7, r6, r63 o1>A3
  A3: cmaci a7, r6, r63 d1>A2 }
; ROUND TO Q15
{ A0: extr r24, a0, 15 rnd=2 sat=2 o0>A1
  A1: extr r24, a0, 15 rnd=2 sat=2 d0>A0
  A2: extr r25, a1, 15 rnd=2 sat=2 o1>A3
  A3: extr r25, a1, 15 rnd=2 sat=2 d1>A2
  L0: ld.d r10, p0+=16 }
{ A0: extr r26, a2, 15 rnd=2 sat=2 o0>A1
  A1: extr r26, a2, 15 rnd=2 sat=2 d0>A0
  A2: extr r27, a3, 15 rnd=2 sat=2 o1>A3
  A3: extr r27, a3, 15 rnd=2 sat=2 d1>A2
  L0: ld.d r12, p0, -8 }
{ A0: extr r28, a4, 15 rnd=2 sat=2 o0>A1
  A1: extr r28, a4, 15 rnd=2 sat=2 d0>A0
  A2: extr r29, a5, 15 rnd=2 sat=2 o1>A3
  A3: extr r29, a5, 15 rnd=2 sat=2 d1>A2 }
group_end:
{ A0: extr r30, a6, 15 rnd=2 sat=2 o0>A1
  A1: extr r30, a6, 15 rnd=2 sat=2 d0>A0
  A2: extr r31, a7, 15 rnd=2 sat=2 o1>A3
  A3: extr r31, a7, 15 rnd=2 sat=2 d1>A2 }

; LAST GROUP
  L1: st.d r24, p1+=32
  L1: st.d r26, p1, -24
  L1: st.d r28, p1, -16
  L1: st.d r30, p1, -8 | B: csrr r15, cycle
  B: csrr r17, bankstall
  L0: st.d r14, p2, 8 | L1: st.d r16, p2, 16
  B: halt

trap_stop:
  B: halt
