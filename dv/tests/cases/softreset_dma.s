.equ OUT, 0x20000
.equ AREA, 0x24000

; A LOOP OF PAIRS, STORES AND LOADS THAT RUNS WELL PAST THE SOFT RESET
  L0: pseti p0, AREA | L1: pseti m0, 8
  L0: pseti p7, OUT
  B: loop0 body_end, 300
{ A0: add r2, r2, 0x101 o0>A1 | A1: add r2, r2, 0x101 d0>A0
  A2: mul r3, r2, r2 o1>A3 | A3: mul r3, r2, r2 d1>A2 }
body_end:
  L0: st.w r2, p0+=m0 | L1: st.w r3, p0, 4

; SUMMARY
  L0: ld.w r4, p0, -8 | L1: ld.w r6, p0, -4
  L0: lnop
  L0: lnop
  L0: lnop
{ A0: add r5, r4, r6 o0>A1 | A1: add r5, r4, r6 d0>A0 }
  L0: st.d r2, p7+=8 | L1: st.w r5, p7, 8
  B: halt
