.equ TABLE, 0x21000
.equ RING, 0x21040
.equ OUT, 0x20100

; SETUP
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: pseti p3, RING | L1: pseti m1, 4
  L0: pseti b3, RING | L1: pseti l3, 32
  L0: pseti p2, TABLE
{ A0: accw a2, r2 zero o0>A1 | A1: accw a2, r2 zero d0>A0
  A2: accw a3, r4 zero o1>A3 | A3: accw a3, r4 zero d1>A2 }
{ A0: add r10, r2, r3 o0>A1 | A1: add r10, r2, r3 d0>A0
  A2: xor r11, r4, r5 o1>A3 | A3: xor r11, r4, r5 d1>A2 }
  B: csrw scratch, r5
first_halt:
  B: halt

; THE STATE WRITTEN WHILE HALTED, IN USE
{ A0: add r20, r10, r11 o0>A1 | A1: add r20, r10, r11 d0>A0
  A2: sub r21, r63, r10 o1>A3 | A3: sub r21, r63, r10 d1>A2 }
{ A0: accr r22, a2 o0>A1 | A1: accr r22, a2 d0>A0
  A2: accrh r23, a2 o1>A3 | A3: accrh r23, a2 d1>A2 }
{ A0: accr r24, a3 o0>A1 | A1: accr r24, a3 d0>A0
  A2: accrh r25, a3 o1>A3 | A3: accrh r25, a3 d1>A2 }
  L0: ld.w r26, p2, 0 | L1: ld.w r27, p3+=m1 circ
  L0: ld.w r28, p3+=m1 circ
  L0: ld.w r29, p3+=m1 circ
  B: csrr r30, scratch
  B: csrr r31, tvec
  B: csrr r32, epc
  B: csrr r33, flags
  B: csrr r34, frm
  B: csrr r35, faultvec
  B: csrr r36, faultperm
  B: csrr r37, votecfg
  B: csrr r38, leakperiod
; A3's shifter was retired by the CSR write, so A2 gives the result
{ A2: sll r39, r10, 3 o2>A3 | A3: sll r39, r10, 3 d2>A2 }
  L0: pget r40, p2 | L1: pget r41, m1
  L0: pget r42, b3 | L1: pget r43, l3
  L0: pget r44, p3
; registers that only the error variant corrupts
{ A0: add r45, r13, r14 o0>A1 | A1: add r45, r13, r14 d0>A0 }
  B: csrr r46, ecccount
  L0: st.d r20, p7, 0 | L1: st.d r22, p7, 8
  L0: st.d r24, p7, 16 | L1: st.d r26, p7, 24
  L0: st.d r28, p7, 32 | L1: st.d r30, p7, 40
  L0: st.d r32, p7, 48 | L1: st.d r34, p7, 56
  L0: st.d r36, p7, 64 | L1: st.d r38, p7, 72
  L0: st.d r40, p7, 80 | L1: st.d r42, p7, 88
  L0: st.d r44, p7, 96 | L1: st.w r46, p7, 104

; RUNNING WINDOW
  B: loop0 spin_end, 2000
spin_end:
  L0: lnop
second_halt:
  B: halt

; r10 and a2 written again at the second halt
{ A0: add r48, r10, r2 o0>A1 | A1: add r48, r10, r2 d0>A0
  A2: accr r49, a2 o1>A3 | A3: accr r49, a2 d1>A2 }
  L0: st.d r48, p7, 112
  B: halt

.org TABLE
.word 0x12345678, 0x0badf00d
.word 0x5a5a0f0f, 0x00f1e2d3
.word 0x0c0ffee0, 0x11111111

.org RING
.word 0xa0000000, 0xa0000004, 0xa0000008, 0xa000000c
.word 0xa0000010, 0xa0000014, 0xa0000018, 0xa000001c
