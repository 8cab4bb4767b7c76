.equ OUT, 0x20000
.equ TABLE, 0x20400

; SETUP
; r2 1.0, r3 2^-24 * 1.5 (a sum of the two rounds up under RNE and RUP only)
  L0: pseti p7, OUT | L1: pseti p0, TABLE
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.w r6, p0, 16
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 | A2: add r58, r0, user o1>A3 | A3: add r58, r0, user d1>A2 }
  B: csrw tvec, r59

; AN FMA IN THE BUNDLE OF A CSRW TO FRM USES THE MODE BEFORE IT
  B: csrw frm, r4
{ A0: fadd r10, r2, r3 dyn o0>A1 | A1: fadd r10, r2, r3 dyn d0>A0 | B: csrw frm, r5 }
{ A1: fadd r11, r2, r3 dyn o0>A2 | A2: fadd r11, r2, r3 dyn d0>A1 | B: csrr r12, frm }
  A2: fsub r13, r0, r3 dyn o3>A0
  B: csrw frm, r0
  A0: fsub r13, r0, r3 dyn d3>A2
  L0: st.d r10, p7+=16 | L1: st.d r12, p7, 8

; FMA FLAGS AND THE SATURATION FLAG OF AN ALU PAIR IN ONE BUNDLE
  B: csrw flags, r0
{ A0: fmul r19, r6, r6 o0>A1 | A1: fmul r19, r6, r6 d0>A0 | A2: adds r20, r6, r6 o1>A3 | A3: adds r20, r6, r6 d1>A2 }
  B: csrr r21, flags
  L0: st.d r20, p7+=8

; FRM AND FLAGS FROM USER MODE, ENTERED WITH RTE
  B: csrw epc, r58
  B: rte
user:
  B: csrw frm, r5
  B: csrr r14, frm
{ A2: fmadd r15, r3, r3, r2 dyn o0>A0 | A0: fmadd r15, r3, r3, r2 dyn d0>A2 }
  B: csrr r16, flags
  B: csrw flags, r0
  B: csrr r17, flags
  L0: st.d r14, p7+=16 | L1: st.d r16, p7, 8
  B: csrr r18, faultvec
  B: halt

; HANDLER: LOG CAUSE, EPC AND TVAL, THEN STOP
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, frm
  L0: st.d r50, p7+=16 | L1: st.d r52, p7, 8
  B: halt

.org TABLE
.word 0x3f800000, 0x33c00000
.word 2, 3
.word 0x7f000000
