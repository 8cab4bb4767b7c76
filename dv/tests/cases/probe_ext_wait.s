.equ OUT, 0x20000
.equ DATA, 0x22000
.equ EXT, 0x80000000

; SETUP
  L0: pseti p1, EXT | L1: pseti p2, DATA
  L0: pseti p7, OUT

; DTCM LOAD IN THE BUNDLE THAT WAITS IN E1 FOR AN EXTERNAL LOAD
  L0: ld.w r10, p1, 0
{ A0: add r11, r10, 1 o0>A1 | A1: add r11, r10, 1 d0>A0 | L1: ld.w r12, p2, 0 }
  L0: st.w r11, p7+=4 | L1: st.w r12, p7, 4
  L0: ld.w r0, p7+=4

; THE SAME WITH BOTH SLOTS LOADING FROM THE DTCM
  L1: ld.d r14, p1, 8
{ A2: sub r16, r14, r15 o1>A3 | A3: sub r16, r14, r15 d1>A2 | L0: ld.d r18, p2, 8 | L1: ld.w r20, p2, 0x44 }
  L0: st.w r16, p7+=4 | L1: st.w r20, p7, 4
  L0: st.d r18, p7, 4
  B: halt

.org DATA
.dword 0x1111111122222222, 0x3333333344444444
.org DATA+0x40
.dword 0x5555555566666666
.org EXT
.dword 0x00000000cafef00d, 0x0000000100000002
