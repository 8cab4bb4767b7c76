.equ EXTERNAL, 0x80000000
.equ OUT, 0x21000

; External loads and stores in every iteration, with DTCM stores between,
; so that a halt request often finds an access on the bus.
  L0: pseti p3, EXTERNAL | L1: pseti p7, OUT
  L0: pseti p4, EXTERNAL+0x400
{ A0: add r10, r0, 0x321 o0>A1 | A1: add r10, r0, 0x321 d0>A0 }
  B: loop0 ext_last, 150
ext_first:
  L0: st.w r10, p4+=4
  L0: ld.w r11, p3+=8 | L1: st.h r10, p7+=8
{ A0: add r10, r10, r11 o1>A1 | A1: add r10, r10, r11 d1>A0 }
  L1: ld.d r12, p3, 0x40
  L0: st.d r12, p7+=8
ext_last:
  L1: st.b r10, p4, 0x200
  L0: st.w r10, p7, 0
last:
  B: halt
