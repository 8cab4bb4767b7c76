.equ OUT, 0x20000
.equ TABLE, 0x21000
.equ RING, 0x21100
.equ SCRATCH, 0x21200

  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: pseti p1, SCRATCH | L1: pseti p2, SCRATCH + 0x40

; EVERY LOAD SIZE AND SIGN
  L0: ld.b r2, p0, 0 | L1: ld.bu r3, p0, 0
  L0: ld.b r4, p0, 1 | L1: ld.bu r5, p0, 3
  L0: ld.b r6, p0, 5 | L1: ld.bu r7, p0, 7
  L0: ld.h r8, p0, 0 | L1: ld.hu r9, p0, 2
  L0: ld.h r10, p0, 6 | L1: ld.hu r11, p0, 6
  L0: ld.w r12, p0, 4 | L1: ld.w r13, p0, 8
  L0: ld.d r14, p0, 8 | L1: ld.d r16, p0, 16
  L0: st.d r2, p7+=16 | L1: st.d r4, p7, 8
  L0: st.d r6, p7+=16 | L1: st.d r8, p7, 8
  L0: st.d r10, p7+=16 | L1: st.d r12, p7, 8
  L0: st.d r14, p7+=16 | L1: st.d r16, p7, 8

; EVERY STORE SIZE AT EVERY LANE
  L0: st.b r16, p1, 0 | L1: st.b r17, p1, 3
  L0: st.b r14, p1, 5 | L1: st.b r15, p1, 6
  L0: st.h r16, p1, 8 | L1: st.h r17, p1, 14
  L0: st.h r14, p1, 18 | L1: st.w r15, p1, 20
  L0: st.w r16, p1, 24 | L1: st.d r14, p1, 32
  L0: ld.d r18, p1, 0 | L1: ld.d r20, p1, 8
  L0: ld.d r22, p1, 16 | L1: ld.d r24, p1, 24
  L0: ld.d r26, p1, 32
  L0: st.d r18, p7+=16 | L1: st.d r20, p7, 8
  L0: st.d r22, p7+=16 | L1: st.d r24, p7, 8
  L0: st.d r26, p7+=8

; POST-INCREMENT, POST-MODIFY AND INDEXED
  L0: pseti m3, 12 | L1: pseti m4, -4
  L0: pseti p3, TABLE + 8 | L1: pseti p4, TABLE + 40
  L0: ld.w r28, p3+=4 | L1: ld.w r29, p4+=-8
  L0: ld.w r30, p3+=m3 | L1: ld.w r31, p4+=m4
  L0: ld.w r32, p3+m3 | L1: ld.w r33, p4+m4
  L0: ld.w r34, p3, -4 | L1: ld.w r35, p4, 4
  L0: pget r36, p3 | L1: pget r37, p4
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=8

; CIRCULAR BUFFER, FORWARD AND BACKWARD WRAP
  L0: pseti b5, RING | L1: pseti l5, 40
  L0: pseti p5, RING + 24 | L1: pseti b6, RING
  L0: pseti l6, 40 | L1: pseti p6, RING + 8
  L0: pseti m6, -16
  B: loop0 ring_end, 11
{ A0: add r38, r38, 0x111 o0>A1 | A1: add r38, r38, 0x111 d0>A0 }
  L0: st.w r38, p5+=8 circ | L1: ld.w r39, p6+=m6 circ
ring_end:
{ A2: add r40, r40, r39 o1>A3 | A3: add r40, r40, r39 d1>A2 }
  L0: pget r42, p5 | L1: pget r43, p6
  L0: ld.d r44, p6+=-12 circ | L1: lnop
  L0: pget r46, p6 | L1: ld.d r48, p0, 24
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8

; CIRCULAR WITH ZERO LENGTH IS LINEAR
  L0: pseti b4, SCRATCH | L1: pseti l4, 0
  L0: pseti p4, SCRATCH + 8
  L0: ld.w r50, p4+=-16 circ
  L0: pget r51, p4
  L0: st.d r50, p7+=8

; TWO SLOTS ON ONE WORD IN ONE BUNDLE
{ A0: add r52, r0, 0x5a5a o0>A1 | A1: add r52, r0, 0x5a5a d0>A0
  A2: add r53, r0, 0x3c3c o1>A3 | A3: add r53, r0, 0x3c3c d1>A2 }
  L0: st.w r52, p2, 0 | L1: st.h r53, p2, 2
  L0: st.b r52, p2, 8 | L1: st.w r53, p2, 8
  L0: ld.w r54, p2, 0 | L1: st.w r52, p2, 0
  L0: ld.w r55, p2, 0 | L1: ld.d r56, p2, 8
  L0: st.d r54, p7+=16 | L1: st.d r56, p7, 8

; LOAD RIGHT AFTER A BUFFERED STORE, ALL OVERLAPS
  L0: st.w r53, p2, 16
  L0: ld.w r58, p2, 16 | L1: ld.b r59, p2, 17
  L0: st.h r52, p2, 24
  L0: ld.d r60, p2, 24
  L0: st.d r58, p7+=16 | L1: st.d r60, p7, 8
  B: halt

.org TABLE
  .dword 0x80ff7f01c3a55a3c, 0x0123456789abcdef
  .dword 0xfedcba9876543210, 0x8000000080000000
  .dword 0x7fffffff7fffffff, 0xffffffff00000001
