.equ EXTERNAL, 0x80004000
.equ OUT, 0x20800

; An external store and load in every pass. The testbench holds one of them
; on the bus, requests a soft reset and runs a DMA burst across it, and the
; program starts again from address 0.
  L0: pseti p3, EXTERNAL | L1: pseti p7, OUT
  B: loop0 pass_end, 80
{ A0: add r2, r2, 0x11 o0>A1 | A1: add r2, r2, 0x11 d0>A0 }
  L0: st.w r2, p3+=8
{ A2: xor r4, r4, r2 o1>A3 | A3: xor r4, r4, r2 d1>A2 }
  L0: ld.w r3, p3, -8
{ A0: add r5, r5, r3 o2>A1 | A1: add r5, r5, r3 d2>A0 }
pass_end:
  L1: st.w r3, p7+=4

  L0: st.w r4, p7, 0 | L1: st.w r5, p7, 4
  B: halt
