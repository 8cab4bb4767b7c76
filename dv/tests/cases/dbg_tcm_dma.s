.equ OUT, 0x20000
.equ BANK, 0x2c040

; A long loop of loads and stores on the bank of the doubleword at 0x2c000,
; which the testbench writes from the debug port and the DMA at once.
  L0: pseti p1, BANK | L1: pseti p2, BANK + 0x40
  L0: pseti p6, OUT

  B: loop0 pass_end, 600
pass:
  L0: ld.d r20, p1, 0 | L1: st.w r10, p2, 0
{ A0: add r10, r10, 0x11 o0>A1 | A1: add r10, r10, 0x11 d0>A0 }
  L0: st.w r20, p1, 8 | L1: ld.d r22, p2, 8
pass_end:
{ A2: xor r11, r11, r22 o1>A3 | A3: xor r11, r11, r22 d1>A2 }

  L0: st.w r10, p6, 0 | L1: st.w r11, p6, 4
  B: halt
