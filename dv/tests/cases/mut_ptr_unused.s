.equ OUT, 0x24000

; P0 holds two bad bits from the start and is never used. Bits 31:29 name
; P0 in LNOP and in these PSETI immediates, but only LD and ST read the
; pointer there, so no machine check may follow.
  L0: pseti p7, OUT | L1: lnop | L2: pseti m1, 4
  L0: lnop | L1: pseti p1, OUT + 0x40
  L0: pget r2, m1 | L1: lnop | L2: lnop
  L1: pset m2, r2 | L2: lnop
  L0: ld.w r3, p1, 0 | L1: lnop
  L0: st.w r2, p7, 0 | L2: st.w r3, p7, 4
  B: halt
