.equ DESC, 0x22000
.equ WORD, 0x22100
.equ DOORBELL, 0x80000100
.equ OUT, 0x20000

  L0: pseti p1, DESC | L1: pseti p2, WORD
  L0: pseti p3, DOORBELL | L1: pseti p7, OUT
{ A0: add r10, r0, 0x1234 o0>A1 | A1: add r10, r0, 0x1234 d0>A0
  A2: add r11, r0, -0x5678 o1>A3 | A3: add r11, r0, -0x5678 d1>A2 }
{ A0: lui r12, 0xcafe o0>A1 | A1: lui r12, 0xcafe d0>A0
  A2: lui r13, 0xbeef o1>A3 | A3: lui r13, 0xbeef d1>A2 }
{ A0: add r14, r0, 1 o0>A1 | A1: add r14, r0, 1 d0>A0 }

; DESCRIPTOR, THEN THE DOORBELL ON THE AXI MASTER IN THE NEXT BUNDLE
  L0: st.d r10, p1, 0 | L1: st.d r12, p1, 8
  L0: st.w r14, p3, 0

; HALFWORDS TO ONE WORD FROM BOTH SLOTS, THEN IN CONSECUTIVE BUNDLES
  L0: st.h r10, p2, 0 | L1: st.h r11, p2, 2
  L0: st.h r12, p2, 4
  L0: st.b r13, p2, 1

; SECOND ROUND AFTER A REWRITE OF THE DESCRIPTOR
{ A0: add r10, r10, 1 o0>A1 | A1: add r10, r10, 1 d0>A0 }
  L0: st.w r10, p1, 4
  L0: st.w r14, p3, 0
  L0: ld.w r15, p3, 0
  L0: st.d r14, p7, 0
  B: halt
