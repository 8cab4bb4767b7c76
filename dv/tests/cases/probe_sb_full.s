.equ OUT, 0x20000
.equ BANK0, 0x23000
.equ EXT, 0x80000000

; SETUP: p0 AND p1 WALK ONE BANK (STRIDE 64), p7 ANOTHER
  L0: pseti p0, BANK0 | L1: pseti p1, BANK0+0x800
  L0: pseti p2, BANK0+0x1000 | L1: pseti p7, OUT
  L0: pseti p3, EXT
{ A0: add r2, r0, 0x11 o0>A1 | A1: add r2, r0, 0x11 d0>A0 | A2: add r3, r0, 0x2200 o1>A3 | A3: add r3, r0, 0x2200 d1>A2 }

; STORES EVERY BUNDLE, SUB-WORD ONES NEED A READ-MODIFY-WRITE, LOADS TO THE SAME BANK
  L0: st.b r2, p0+=64 | L1: st.b r3, p1+=64
  L0: st.h r2, p0+=64 | L1: st.h r3, p1+=64
  L0: st.w r2, p0+=64 | L1: st.w r3, p1+=64
  L0: st.b r2, p0+=64 | L1: st.b r3, p1+=64
  L0: ld.w r10, p2+=64 | L1: ld.w r11, p0, -64
  L0: st.h r2, p0+=64 | L1: st.h r3, p1+=64
  L0: st.w r2, p0+=64 | L1: st.w r3, p1+=64
  L0: st.b r2, p0+=64 | L1: st.b r3, p1+=64
  L0: st.h r2, p0+=64 | L1: st.h r3, p1+=64
  L0: ld.w r12, p2+=64 | L1: ld.w r13, p0, -64
  L0: st.w r2, p3+=8
  L0: st.w r2, p0+=64 | L1: st.w r3, p1+=64
  L0: st.b r2, p0+=64 | L1: st.b r3, p1+=64
  L0: st.h r2, p0+=64 | L1: st.h r3, p1+=64
  L0: st.w r2, p0+=64 | L1: st.w r3, p1+=64
  L0: ld.w r14, p2+=64 | L1: ld.w r15, p0, -64
  L0: st.b r2, p0+=64 | L1: st.b r3, p1+=64
  L0: st.h r2, p0+=64 | L1: st.h r3, p1+=64
  L0: st.w r2, p0+=64 | L1: st.w r3, p1+=64
  L0: st.b r2, p0+=64 | L1: st.b r3, p1+=64
  L0: ld.w r16, p2+=64 | L1: ld.w r17, p0, -64
  L0: st.w r2, p3+=8
  L0: st.h r2, p0+=64 | L1: st.h r3, p1+=64
  L0: st.w r2, p0+=64 | L1: st.w r3, p1+=64
  L0: st.b r2, p0+=64 | L1: st.b r3, p1+=64
  L0: st.h r2, p0+=64 | L1: st.h r3, p1+=64
  L0: ld.w r18, p2+=64 | L1: ld.w r19, p0, -64
  L0: st.w r2, p0+=64 | L1: st.w r3, p1+=64
  L0: st.b r2, p0+=64 | L1: st.b r3, p1+=64
  L0: st.h r2, p0+=64 | L1: st.h r3, p1+=64
  L0: st.w r2, p0+=64 | L1: st.w r3, p1+=64
  L0: ld.w r20, p2+=64 | L1: ld.w r21, p0, -64
  L0: st.w r2, p3+=8

; STORE THE LOADED VALUES
  L0: st.w r10, p7+=4 | L1: st.w r11, p7, 4
  L0: ld.w r0, p7+=4
  L0: st.w r12, p7+=4 | L1: st.w r13, p7, 4
  L0: ld.w r0, p7+=4
  L0: st.w r14, p7+=4 | L1: st.w r15, p7, 4
  L0: ld.w r0, p7+=4
  L0: st.w r16, p7+=4 | L1: st.w r17, p7, 4
  L0: ld.w r0, p7+=4
  L0: st.w r18, p7+=4 | L1: st.w r19, p7, 4
  L0: ld.w r0, p7+=4
  L0: st.w r20, p7+=4 | L1: st.w r21, p7, 4
  L0: ld.w r0, p7+=4
  B: halt

.org BANK0-0x40
.dword 0x0123456789abcdef
