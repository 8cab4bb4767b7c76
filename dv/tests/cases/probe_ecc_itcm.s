.equ OUT, 0x20000

; THE ITCM WORD AT 0x100, INSIDE THE FIRST BODY BUNDLE, HOLDS A DOUBLE-BIT ERROR
  L0: pseti p7, OUT
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  B: br setup
.org 0xf4
setup:
  B: loop0 body_end, 3
{ A0: add r1, r1, 1 o1>A1 | A1: add r1, r1, 1 d1>A0 }
body_end:
{ A2: add r2, r2, r1 o2>A3 | A3: add r2, r2, r1 d2>A2 }
  L0: st.w r2, p7+=4
  B: halt

handler:
  B: csrr r50, mcause
  B: csrr r51, epc
  L0: st.w r50, p7+=4 | L1: st.w r51, p7, 4
  L0: st.w r1, p7, 8
  B: halt
