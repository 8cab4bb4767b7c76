.equ TABLE, 0x20000
.equ OUT, 0x20400
.equ EXTERNAL, 0x80000000

; SETUP
; r2 1.5, r3 -2.75, r4 1e-38, r5 3.0e38, r6 0.1, r7 -1.0
  L0: pseti p0, TABLE | L1: pseti p3, EXTERNAL
  L0: pseti p7, OUT | L1: pseti p1, TABLE + 0x100
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.d r6, p0, 16

; HOLD AT C: EXTERNAL LOADS AND STORES WITH FMAS IN E1 TO E4 BEHIND THEM
  B: loop0 external_end, 6
{ A0: fmul r10, r2, r3 o0>A1 | A1: fmul r10, r2, r3 d0>A0 | A2: fmadd r11, r4, r6, r4 o1>A0 }
{ A1: fadd r12, r2, r7 o0>A2 | A2: fadd r12, r2, r7 d0>A1 | A0: fmadd r11, r4, r6, r4 d1>A2 | L0: ld.w r20, p3+=4 }
{ A0: fnmsub r13, r5, r7, r5 rup o0>A2 | A2: fnmsub r13, r5, r7, r5 rup d0>A0 }
{ A1: fmsub r14, r10, r12, r11 rdn o0>A0 | A0: fmsub r14, r10, r12, r11 rdn d0>A1 | L1: st.w r10, p3, 0x40 }
{ A2: fmul r15, r20, r2 o0>A1 | A1: fmul r15, r20, r2 d0>A2 }
{ A0: fadd r2, r2, r6 o0>A1 | A1: fadd r2, r2, r6 d0>A0 }
  L0: st.d r10, p7+=16 | L1: st.d r12, p7, 8
external_end:
  L0: st.d r14, p7+=16 | L1: st.w r20, p7, 8

; HOLD AT E1: L0 AND L1 ON ONE BANK IN TWO ROWS, FMAS IN FLIGHT
  B: loop0 bank_end, 6
{ A0: fmul r21, r2, r6 o0>A2 | A2: fmul r21, r2, r6 d0>A0 | L0: ld.w r22, p1, 0 | L1: ld.w r23, p1, 64 }
{ A1: fmadd r24, r21, r3, r7 o0>A0 | A0: fmadd r24, r21, r3, r7 d0>A1 | L0: st.w r21, p1, 128 | L1: ld.w r25, p1, 192 }
{ A2: fmadd r26, r22, r23, r24 rtz o0>A1 | A1: fmadd r26, r22, r23, r24 rtz d0>A2 | L0: ld.w r27, p1, 128 | L1: ld.w r28, p1, 256 }
{ A0: fsub r29, r27, r25 o0>A1 | A1: fsub r29, r27, r25 d0>A0 }
  L0: st.d r26, p7+=16 | L1: st.d r28, p7, 8
bank_end:
{ A1: fadd r2, r2, r2 o0>A2 | A2: fadd r2, r2, r2 d0>A1 | L0: st.w r24, p1+=4 }

; DISCARDED FMAS: A TAKEN BRANCH, A CSRW AND A TRAP-FREE SYNC BEHIND FMAS
{ A0: fmul r30, r3, r3 o0>A1 | A1: fmul r30, r3, r3 d0>A0 }
  B: br skip
{ A0: fmul r30, r7, r7 o0>A1 | A1: fmul r30, r7, r7 d0>A0 }
{ A1: fmul r31, r7, r7 o0>A2 | A2: fmul r31, r7, r7 d0>A1 }
skip:
{ A2: fadd r32, r30, r6 o0>A0 | A0: fadd r32, r30, r6 d0>A2 | B: csrw frm, r0 }
{ A1: fmul r33, r32, r32 dyn o0>A0 | A0: fmul r33, r32, r32 dyn d0>A1 }
{ A0: fmadd r34, r33, r2, r3 o0>A2 | A2: fmadd r34, r33, r2, r3 d0>A0 | B: sync }
{ A1: fsub r35, r34, r33 o0>A2 | A2: fsub r35, r34, r33 d0>A1 }
  L0: st.d r30, p7+=16 | L1: st.d r32, p7, 8
  L0: st.d r34, p7+=16
  B: csrr r36, flags
  L0: st.w r36, p7, 0
  B: halt

.org TABLE
.word 0x3fc00000, 0xc0300000
.word 0x006ce3ee, 0x7f61b1e6
.word 0x3dcccccd, 0xbf800000
.org TABLE + 0x100
.word 0x40000000, 0, 0, 0, 0, 0, 0, 0
.word 0, 0, 0, 0, 0, 0, 0, 0
.word 0x3f000000, 0, 0, 0, 0, 0, 0, 0
.word 0, 0, 0, 0, 0, 0, 0, 0
.word 0, 0, 0, 0, 0, 0, 0, 0
.word 0, 0, 0, 0, 0, 0, 0, 0
.word 0, 0, 0, 0, 0, 0, 0, 0
.word 0, 0, 0, 0, 0, 0, 0, 0
.word 0x40400000, 0, 0, 0, 0, 0, 0, 0

.org EXTERNAL
.word 0x3f800000, 0x00000001, 0x80800000, 0x7f7fffff, 0x40490fdb, 0xc2c80000
