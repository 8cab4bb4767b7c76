.equ OUT, 0x20000
.equ AREA, 0x22000
.equ EXTERNAL, 0x80002000

  L0: pseti p0, AREA | L1: pseti p1, EXTERNAL
  L0: pseti p7, OUT | L1: pseti m1, 8

; TRAFFIC ON EVERY PORT: DTCM STORES AND LOADS, EXTERNAL STORES AND LOADS
  B: loop0 traffic_end, 120
{ A0: add r2, r2, 0x101 o0>A1 | A1: add r2, r2, 0x101 d0>A0
  A2: mul r3, r2, r2 o1>A3 | A3: mul r3, r2, r2 d1>A2 }
  L0: st.w r2, p0+=m1 | L1: st.w r3, p0, 4
  L0: ld.w r4, p0, -8 | L1: st.w r2, p1+=4
traffic_end:
{ A0: add r5, r5, r4 o0>A1 | A1: add r5, r5, r4 d0>A0 }
  L0: ld.w r6, p1, -4
  L0: lnop
  L0: lnop
  L0: lnop
  L0: st.d r2, p7+=16 | L1: st.d r4, p7, 8
  L0: st.w r6, p7+=8
  B: halt
