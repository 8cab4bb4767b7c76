.equ OUT, 0x20000
.equ AREA, 0x24000

; r5, r9, a3 AND a5 HOLD DOUBLE-BIT ERRORS FROM THE START (SEE THE ARGS FILE)
; Each is overwritten by a producer P and read by a consumer X that the
; load-store unit holds in E1 while P passes W. X reads the bad word in R,
; because P has not reached W yet, and takes P's value from the bypass.
; Addresses 64 bytes apart share a bank, so two loads to them hold E1 for a
; cycle. A load three bundles behind a store to its own word waits three.
  L0: pseti p0, AREA | L1: pseti p1, AREA + 0x40
  L0: pseti p2, AREA + 0x100 | L1: pseti p3, AREA + 0x200
  L0: pseti p7, OUT
{ A0: add r20, r0, 0x321 o0>A1 | A1: add r20, r0, 0x321 d0>A0 }
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop

; REGISTER, ONE-CYCLE HOLD THAT STARTS WITH P IN W
reg_p:
{ A0: add r5, r0, 7 o0>A1 | A1: add r5, r0, 7 d0>A0 }
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
reg_x:
{ A2: add r6, r5, 1 o1>A3 | A3: add r6, r5, 1 d1>A2 | L0: ld.w r7, p0, 0 | L1: ld.w r8, p1, 0 }
  L0: st.w r6, p7+=4
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop

; REGISTER, THREE-CYCLE HOLD THAT STARTS WITH P IN C
long_p:
{ A0: add r9, r0, 11 o0>A1 | A1: add r9, r0, 11 d0>A0 }
  L0: st.w r20, p2, 0
  L0: lnop
  L0: lnop
long_x:
{ A2: add r10, r9, 1 o1>A3 | A3: add r10, r9, 1 d1>A2 | L0: ld.w r11, p2, 0 }
  L0: st.w r10, p7+=4 | L1: st.w r11, p7, 0x40
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop

; ACCUMULATOR, ONE-CYCLE HOLD THAT STARTS WITH P IN W
acc_p:
{ A0: accw a3, r20 zero o0>A1 | A1: accw a3, r20 zero d0>A0 }
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
acc_x:
{ A2: accr r12, a3 o1>A3 | A3: accr r12, a3 d1>A2 | L0: ld.w r7, p0, 4 | L1: ld.w r8, p1, 4 }
  L0: st.w r12, p7+=4
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop

; ACCUMULATOR, THREE-CYCLE HOLD THAT STARTS WITH P IN C
acc_long_p:
{ A0: accw a5, r6 zero o0>A1 | A1: accw a5, r6 zero d0>A0 }
  L0: st.w r20, p3, 0
  L0: lnop
  L0: lnop
acc_long_x:
{ A2: accr r13, a5 o1>A3 | A3: accr r13, a5 d1>A2 | L0: ld.w r14, p3, 0 }
  L0: st.w r13, p7+=4 | L1: st.w r14, p7, 0x40
  B: halt
