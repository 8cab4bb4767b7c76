.equ OUT, 0x20000
.equ TABLE, 0x21000
.equ SCRATCH, 0x21200
.equ RING, 0x21300

  L0: pseti p0, TABLE | L1: pseti p7, OUT | L2: pseti p1, SCRATCH
  L2: pseti m2, 8 | L0: pseti p2, SCRATCH + 0x40

; EVERY LOAD SIZE IN L2
  L2: ld.b r2, p0, 1 | L0: ld.bu r3, p0, 1
  L2: ld.bu r4, p0, 7 | L1: ld.h r5, p0, 6
  L2: ld.h r6, p0, 2 | L0: ld.hu r7, p0, 2
  L2: ld.w r8, p0, 4 | L1: ld.w r9, p0, 12
  L2: ld.d r10, p0, 8 | L0: ld.d r12, p0, 16 | L1: ld.d r14, p0, 24
  L2: st.d r2, p7+=16 | L0: st.d r4, p2, 0 | L1: st.d r6, p2, 8
  L2: st.d r8, p7+=16 | L1: st.d r10, p2, 16
  L0: st.d r12, p7+=16 | L2: st.d r14, p2, 24

; EVERY STORE SIZE IN L2, AND THE HIGHEST SLOT'S BYTE KEPT
  L2: st.b r2, p1, 0 | L1: st.b r3, p1, 0 | L0: st.b r4, p1, 0
  L0: st.h r5, p1, 2 | L2: st.b r6, p1, 3
  L1: st.w r8, p1, 4 | L0: st.w r9, p1, 4 | L2: st.h r10, p1, 6
  L0: st.d r12, p1, 8 | L1: st.w r14, p1, 12 | L2: st.b r15, p1, 9
  L2: st.d r10, p1, 16 | L0: st.d r12, p1, 16
  L0: ld.d r16, p1, 0 | L1: ld.d r18, p1, 8 | L2: ld.d r20, p1, 16
  L0: st.d r16, p7+=16 | L1: st.d r18, p7, 8
  L2: st.d r20, p7+=8

; A LOAD READS THE OLD BYTE UNDER A STORE OF ITS OWN BUNDLE
  L0: st.w r8, p1, 0 | L2: ld.w r22, p1, 0
  L2: st.w r9, p1, 0 | L0: ld.w r23, p1, 0 | L1: ld.h r24, p1, 2
  L1: st.h r10, p1, 2 | L2: ld.w r25, p1, 0
  L0: ld.w r26, p1, 0
  L0: st.d r22, p7+=16 | L1: st.d r24, p7, 8
  L2: st.d r26, p7+=8

; POINTER UPDATES IN ALL THREE SLOTS
  L0: pseti p3, TABLE | L1: pseti p4, TABLE + 32 | L2: pseti p5, TABLE + 16
  L0: pseti m3, 4 | L1: pseti m4, -4
  L0: ld.w r28, p3+=m3 | L1: ld.w r29, p4+=-8 | L2: ld.w r30, p5+=12
  L0: ld.w r31, p3+m3 | L1: ld.w r32, p4+=m4 | L2: ld.w r33, p5+m2
  L2: pget r34, p3 | L0: pget r35, p5 | L1: pget r36, p4
  L2: pget r37, m2 | L0: pset m5, r29
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L2: st.d r32, p7+=16 | L0: st.d r34, p7, 8
  L1: st.d r36, p7+=8

; CIRCULAR BUFFER IN L2
  L2: pseti b6, RING | L0: pseti l6, 24
  L2: pseti p6, RING + 16
  L2: ld.w r38, p6+=8 circ
  L2: ld.w r39, p6+=8 circ
  L2: ld.w r40, p6+=m2 circ
  L2: pget r41, p6 | L0: lnop | L1: lnop
  L2: lnop
  L0: st.d r38, p7+=16 | L2: st.d r40, p7, 8

; LOAD RESULTS OF L2 USED AT ONCE
  L2: ld.w r42, p0, 0
{ A0: add r43, r42, 5 o0>A1 | A1: add r43, r42, 5 d0>A0 | L2: ld.d r44, p0, 8 }
{ A2: add r46, r44, r45 o1>A3 | A3: add r46, r44, r45 d1>A2 | L2: st.w r43, p7, 0 | L0: st.w r46, p7, 4 }
  L1: ld.d r48, p7+=8
  L2: st.d r48, p7+=8
  B: halt

.org TABLE
  .dword 0x8182838485868788, 0x1122334455667788, 0x99aabbccddeeff00, 0x0f1e2d3c4b5a6978
  .dword 0x7f6e5d4c3b2a1908, 0xfedcba9876543210
.org RING
  .dword 0x0000000200000001, 0x0000000400000003, 0x0000000600000005
