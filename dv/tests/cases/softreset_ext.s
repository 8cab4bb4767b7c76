.equ EXTERNAL, 0x80004000
.equ OUT, 0x20800

; EXTERNAL STORES AND LOADS, EACH HELD AT C UNTIL ITS RESPONSE
  L0: pseti p3, EXTERNAL | L1: pseti p7, OUT
  B: loop0 body_end, 60
{ A0: add r2, r2, 0x11 o0>A1 | A1: add r2, r2, 0x11 d0>A0 }
  L0: st.w r2, p3+=8
  L0: ld.w r3, p3, -8
  L0: lnop
  L0: lnop
body_end:
  L1: st.w r3, p7+=4
  B: halt
