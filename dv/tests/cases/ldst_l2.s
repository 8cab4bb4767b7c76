.equ OUT, 0x20000
.equ TABLE, 0x21000
.equ RING, 0x21100
.equ SCRATCH, 0x21200

  L0: pseti p0, TABLE | L1: pseti p7, OUT | L2: pseti p1, SCRATCH
  L2: pseti p2, SCRATCH + 0x40

; EVERY LOAD SIZE AND SIGN ON L2
  L2: ld.b r2, p0, 0
  L2: ld.bu r3, p0, 0
  L0: ld.b r4, p0, 1 | L2: ld.bu r5, p0, 3
  L1: ld.b r6, p0, 5 | L2: ld.bu r7, p0, 7
  L2: ld.h r8, p0, 0
  L0: ld.hu r9, p0, 2 | L2: ld.h r10, p0, 6
  L2: ld.hu r11, p0, 6
  L1: ld.w r12, p0, 4 | L2: ld.w r13, p0, 8
  L2: ld.d r14, p0, 8
  L0: ld.d r16, p0, 16 | L2: ld.d r18, p0, 24
  L0: st.d r2, p7+=16 | L1: st.d r4, p7, 8 | L2: st.d r6, p7, 24
  L0: st.d r8, p7+=32 | L2: st.d r10, p7, 24
  L2: st.d r12, p7+=8
  L2: st.d r14, p7+=8
  L1: st.d r16, p7+=16 | L2: st.d r18, p7, 8

; EVERY STORE SIZE AT EVERY LANE ON L2
  L2: st.b r16, p1, 0
  L2: st.b r17, p1, 3
  L0: st.b r14, p1, 5 | L2: st.b r15, p1, 6
  L2: st.h r16, p1, 8
  L1: st.h r17, p1, 14 | L2: st.h r14, p1, 18
  L2: st.w r15, p1, 20
  L2: st.w r16, p1, 24
  L2: st.d r14, p1, 32
  L0: ld.d r20, p1, 0 | L1: ld.d r22, p1, 8 | L2: ld.d r24, p1, 16
  L2: ld.d r26, p1, 24
  L2: ld.d r28, p1, 32
  L0: st.d r20, p7+=24 | L1: st.d r22, p7, 8 | L2: st.d r24, p7, 16
  L1: st.d r26, p7+=16 | L2: st.d r28, p7, 8

; POST-INCREMENT, POST-MODIFY, INDEXED AND OFFSET ON L2
  L0: pseti m3, 12 | L1: pseti m4, -4 | L2: pseti p3, TABLE + 8
  L2: pseti p4, TABLE + 40
  L2: ld.w r30, p3+=4
  L0: ld.w r31, p4+=-8 | L2: ld.w r32, p3+=m3
  L2: ld.w r33, p4+=m4
  L2: ld.w r34, p3+m3
  L2: ld.w r35, p4+m4
  L2: ld.w r36, p3, -4
  L0: pget r37, p3 | L1: pget r38, p4 | L2: pget r39, m3
  L2: pget r40, p4
  L0: st.d r30, p7+=16 | L2: st.d r32, p7, 8
  L1: st.d r34, p7+=16 | L2: st.d r36, p7, 8
  L2: st.d r38, p7+=8
  L2: st.w r40, p7+=8

; POINTER SETS AND A NOP ON L2
  L2: pseti b6, RING
  L0: pseti l6, 40 | L2: pset m6, r39
  L2: pset p6, r37
  L2: lnop
  L0: pget r41, m6 | L1: pget r42, b6 | L2: pget r43, l6
  L2: st.w r41, p7+=8
  L2: st.d r42, p7+=8

; CIRCULAR BUFFER ON L2, FORWARD AND BACKWARD WRAP
  L2: pseti b5, RING
  L2: pseti l5, 40
  L2: pseti p5, RING + 24
  L2: pseti p6, RING + 8
  L2: pseti m6, -16
  B: loop0 ring_end, 11
{ A0: add r44, r44, 0x111 o0>A1 | A1: add r44, r44, 0x111 d0>A0 }
  L0: st.w r44, p5+=8 circ | L2: ld.w r45, p6+=m6 circ
ring_end:
{ A2: add r46, r46, r45 o1>A3 | A3: add r46, r46, r45 d1>A2 }
  L0: pget r48, p5 | L2: pget r49, p6
  L2: ld.d r50, p6+=-12 circ
  L2: pget r52, p6
  L0: st.d r46, p7+=16 | L2: st.d r48, p7, 8
  L1: st.d r50, p7+=8 | L2: st.w r52, p7, 8
  L2: ld.w r53, p0, 0x20
  L2: st.w r53, p7+=16

; POST-INCREMENT CHAIN ACROSS THE THREE SLOTS
; Each bundle uses the pointers that the bundle before it updated, from
; another slot, so every read of a pointer is forwarded.
  L0: pseti p1, TABLE | L1: pseti p2, TABLE + 0x10 | L2: pseti p3, TABLE + 0x20
  L0: ld.w r2, p1+=4 | L1: ld.w r3, p2+=4 | L2: ld.w r4, p3+=4
  L0: ld.w r5, p3+=4 | L1: ld.w r6, p1+=4 | L2: ld.w r7, p2+=4
  L0: ld.w r8, p2+=4 | L1: ld.w r9, p3+=4 | L2: ld.w r10, p1+=4
  L2: ld.w r11, p1+=4
  L1: ld.w r12, p1+=4
  L0: ld.w r13, p1+=4
  L0: ld.w r15, p2+=m4 | L1: ld.w r16, p3+=m3 | L2: ld.w r14, p1, 0
  L0: pget r17, p1 | L1: pget r18, p2 | L2: pget r19, p3
  L0: st.d r2, p7+=24 | L1: st.d r4, p7, 8 | L2: st.d r6, p7, 16
  L0: st.d r8, p7+=24 | L1: st.d r10, p7, 8 | L2: st.d r12, p7, 16
  L0: st.d r14, p7+=24 | L1: st.d r16, p7, 8 | L2: st.d r18, p7, 16
  B: halt

.org TABLE
  .dword 0x80ff7f01c3a55a3c, 0x0123456789abcdef
  .dword 0xfedcba9876543210, 0x8000000080000000
  .dword 0x7fffffff7fffffff, 0xffffffff00000001
  .dword 0x1122334455667788, 0x99aabbccddeeff00
  .dword 0x0f1e2d3c4b5a6978, 0x8796a5b4c3d2e1f0
