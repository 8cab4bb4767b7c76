.equ OUT, 0x20000
.equ IN, 0x21000

; A store and load stream over the low DTCM while the testbench reads the
; unmapped window of the AXI slave beside the ITCM and the high DTCM.
  L0: pseti p0, OUT | L1: pseti p1, IN
  B: loop0 body_end, 400
{ A0: add r1, r1, 3 o0>A1 | A1: add r1, r1, 3 d0>A0 }
  L0: st.w r1, p0+=4 | L1: ld.w r2, p1+=4
body_end:
{ A0: add r3, r3, r2 o1>A1 | A1: add r3, r3, r2 d1>A0 }
  L0: st.w r3, p0, 0
  B: halt
