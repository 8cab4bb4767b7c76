.equ OUT, 0x24000
.equ RING, 0x24100

  L0: pseti p7, OUT
  L0: pseti p1, RING + 32 | L1: pseti p2, RING + 8 | L2: pseti p3, RING + 24
  L2: pseti m3, 24

; LENGTH FROM THE LATE PATH
; The bundle before writes L1 in E1 while the access reads it in R, so the
; length must come from E2 for the update to wrap forward.
  L0: pseti b1, RING | L1: pseti l1, 40
  L0: ld.w r2, p1+=8 circ

; BASE AND LENGTH FROM THE LATE PATH
; A backward wrap depends on the base as well.
  L0: pseti b2, RING | L2: pseti l2, 40
  L1: ld.w r3, p2+=-16 circ

; POST-MODIFY IN L2
  L1: pseti b3, RING | L0: pseti l3, 40
  L2: st.w r2, p3+=m3 circ

  L0: pget r4, p1 | L1: pget r5, p2 | L2: pget r6, p3
  L0: st.w r4, p7, 0 | L1: st.w r5, p7, 4 | L2: st.w r6, p7, 8
  B: halt
