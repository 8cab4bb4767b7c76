.equ OUT, 0x21000

; r1 comes from the debugger, written in the reset state. The loop runs
; long enough for the transfers that must fail while the core runs.
  L0: pseti p1, OUT
{ A0: add r2, r1, 0x10 o0>A1 | A1: add r2, r1, 0x10 d0>A0 }
  B: loop0 body_last, 400
{ A0: add r2, r2, r1 o1>A1 | A1: add r2, r2, r1 d1>A0 | A2: xor r3, r3, r2 o2>A3 | A3: xor r3, r3, r2 d2>A2 }
  L0: st.w r2, p1+=4 | L1: st.w r3, p1, 0x800
body_last:
  B: bnop
{ A0: add r4, r2, r3 o3>A1 | A1: add r4, r2, r3 d3>A0 }
  L0: st.w r4, p1, 0
last:
  B: halt
