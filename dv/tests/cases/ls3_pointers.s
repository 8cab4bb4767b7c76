.equ OUT, 0x20000
.equ TABLE, 0x21000

; POINTER WRITES OF EVERY SLOT READ BY EVERY SLOT IN THE NEXT BUNDLE
  L0: pseti p7, OUT
  L0: pseti p0, TABLE | L1: pseti p1, TABLE + 8 | L2: pseti p2, TABLE + 16
  L2: pget r2, p0 | L0: pget r3, p1 | L1: pget r4, p2
  L0: pget r5, p0 | L1: pget r6, p1 | L2: pget r7, p2
  L2: pseti p3, TABLE + 24 | L0: pseti m3, 8
  L0: ld.w r8, p3, 0 | L1: ld.w r9, p3, 4 | L2: ld.w r10, p3+=m3
  L1: pseti p4, TABLE + 4 | L2: pseti m4, -4
  L2: ld.w r11, p4+=m4 | L0: pget r12, m4
  L0: ld.w r13, p4, 0 | L2: pget r14, p4
  L0: st.d r2, p7+=16 | L1: st.d r4, p7, 8
  L0: st.d r6, p7+=16 | L1: st.d r8, p7, 8
  L0: st.d r10, p7+=16 | L1: st.d r12, p7, 8
  L2: st.w r14, p7+=8

; POST-INCREMENTS OF L2 USED BY THE NEXT BUNDLES
  L2: pseti p5, TABLE
  L2: ld.w r16, p5+=4
  L2: ld.w r17, p5+=4 | L0: pget r18, p5
  L0: ld.w r19, p5+=4 | L2: pget r20, p5
  L1: ld.w r21, p5, 0 | L2: pset p6, r20
  L2: ld.w r22, p6, 0 | L0: pget r23, p6
  L0: st.d r16, p7+=16 | L1: st.d r18, p7, 8
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  B: halt

.org TABLE
  .dword 0x1111111122222222, 0x3333333344444444, 0x5555555566666666, 0x7777777788888888
