.equ OUT, 0x21000

; The result words accumulate over both runs of the program, because the
; soft reset keeps the DTCM: each run adds to what the one before stored.
  L0: pseti p1, OUT
  L0: ld.w r1, p1, 0
{ A0: add r2, r0, 3 o0>A1 | A1: add r2, r0, 3 d0>A0 }
  B: loop0 soft_last, 300
{ A0: add r1, r1, r2 o1>A1 | A1: add r1, r1, r2 d1>A0 | A2: mul r3, r1, r2 o2>A3 | A3: mul r3, r1, r2 d2>A2 }
soft_last:
  L0: st.w r3, p1, 0x100 | L1: st.w r1, p1, 0x200
  L0: st.w r1, p1, 0
last:
  B: halt
