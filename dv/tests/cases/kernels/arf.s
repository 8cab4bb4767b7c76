.equ PARAM, 0x20000
.equ GAIN, 0x20040
.equ STATE, 0x20060
.equ IN, 0x20100
.equ OUT, 0x21100

; Registers: r40 G1, r41 G2, r42 GG1, r43 GG2, r2 to r5 i1 to i4,
; r6 and r7 the fed-back i5 and i6, op13 and op14 in r8 and r9,
; every other opN in r(10 + N)

; MACHINE CHECKS STOP THE RUN
  L0: pseti p7, trap_stop
  L0: pget r47, p7
  B: csrw tvec, r47

; SETUP
  L0: pseti p2, PARAM | L1: pseti p3, GAIN
  L0: pseti p0, IN | L1: pseti p1, OUT
  L0: ld.w r1, p2, 0 | L1: ld.d r6, p3, STATE - GAIN
  L0: ld.d r40, p3, 0 | L1: ld.d r42, p3, 8
  L0: ld.d r4, p0, 8
  L0: ld.d r2, p0+=16 | L1: ld.w r46, p2, 24
  B: csrw faultvec, r46

; TIMED KERNEL
  B: csrr r44, cycle
  B: loop0 record_end, r1

; op4 and op9 are split into free slots. Each duplicate is at least five
; bundles ahead of its first consumer, the latency of a split duplicate on a
; marked operator, so a marked operator costs no cycles.
; t0
{ A0: mul2q r15, r40, r4 o0>A1
  A1: mul2q r15, r40, r4 d0>A0
  A2: mul2q r16, r41, r5 o0>A3
  A3: mul2q r16, r41, r5 d0>A2
  L1: st.d r6, p1, -8 }
; t1
{ A0: mul2q r17, r40, r5 o0>A1
  A1: mul2q r17, r40, r5 d0>A0
  A2: mul2q r18, r41, r4 o0>A3
  A3: mul2q r18, r41, r4 d0>A2 }
; t2
{ A0: mul2q r11, r42, r2 o0>A1
  A1: mul2q r11, r42, r2 d0>A0
  A2: mul2q r12, r43, r3 o0>A3
  A3: mul2q r12, r43, r3 d0>A2
  L0: ld.d r4, p0, 8 }
; t3
{ A0: adds2 r21, r15, r16 o0>A1
  A1: adds2 r21, r15, r16 d0>A0
  A2: mul2q r13, r40, r3 o0>A3
  A3: mul2q r13, r40, r3 d0>A2 }
; t4
{ A0: adds2 r22, r17, r18 o0>A1
  A1: adds2 r22, r17, r18 d0>A0
  A2: adds2 r8, r21, r6 o0>A3
  A3: adds2 r8, r21, r6 d0>A2 }
; t5
{ A0: adds2 r9, r7, r22 o0>A1
  A1: adds2 r9, r7, r22 d0>A0
  A2: mul2q r26, r8, r41 o0>A3
  A3: mul2q r26, r8, r41 d0>A2 }
; t6
{ A0: mul2q r25, r40, r9 o0>A1
  A1: mul2q r25, r40, r9 d0>A0
  A2: mul2q r28, r9, r41 o0>A3
  A3: mul2q r28, r9, r41 d0>A2 }
; t7
{ A0: mul2q r27, r8, r40 o0>A1
  A1: mul2q r27, r8, r40 d0>A0
  A2: mul2q r14, r41, r2 o1>A3 }
; t8
{ A0: adds2 r19, r11, r12 o2>A1
  A3: mul2q r14, r41, r2 d1>A2
  L1: st.d r8, p1+=16 }
; t9
{ A1: adds2 r19, r11, r12 d2>A0
  A2: adds2 r29, r25, r26 o0>A3
  A3: adds2 r29, r25, r26 d0>A2
  L0: ld.d r2, p0+=16 }
; t10
{ A0: adds2 r30, r27, r28 o0>A1
  A1: adds2 r30, r27, r28 d0>A0
  A2: mul2q r32, r29, r41 o0>A3
  A3: mul2q r32, r29, r41 d0>A2 }
; t11
{ A0: mul2q r31, r40, r30 o0>A1
  A1: mul2q r31, r40, r30 d0>A0
  A2: mul2q r34, r30, r41 o0>A3
  A3: mul2q r34, r30, r41 d0>A2 }
; t12
{ A0: mul2q r33, r29, r40 o0>A1
  A1: mul2q r33, r29, r40 d0>A0 }
; t13
{ A2: adds2 r20, r13, r14 o0>A3
  A3: adds2 r20, r13, r14 d0>A2 }
; t14
{ A0: adds2 r35, r31, r32 o0>A1
  A1: adds2 r35, r31, r32 d0>A0 }
; t15
{ A0: adds2 r36, r33, r34 o0>A1
  A1: adds2 r36, r33, r34 d0>A0
  A2: adds2 r6, r19, r35 o0>A3
  A3: adds2 r6, r19, r35 d0>A2 }
; t16
record_end:
{ A0: adds2 r7, r20, r36 o0>A1
  A1: adds2 r7, r20, r36 d0>A0 }

; LAST RECORD
  L1: st.d r6, p1, -8 | B: csrr r45, cycle
  L0: st.d r44, p2, 8
  B: halt

trap_stop:
  B: halt
