.equ EXTERNAL, 0x80000000
.equ OUT, 0x20000

  L0: pseti p3, EXTERNAL | L1: pseti p7, OUT
  L0: pseti p4, EXTERNAL + 0x100
{ A0: lui r10, 0x8765 o0>A1 | A1: lui r10, 0x8765 d0>A0
  A2: add r11, r0, -3 o1>A3 | A3: add r11, r0, -3 d1>A2 }

; LOADS OF EVERY SIZE, THEN THREE SPARE BUNDLES BEFORE THE USE
  L0: ld.b r12, p3, 7
  L0: ld.bu r13, p3, 7
  L0: ld.h r14, p3, 2
  L0: ld.hu r15, p3, 6
  L0: ld.w r16, p3, 4
  L1: ld.d r18, p3, 8
  L0: lnop
  L0: lnop
  L0: lnop
  L0: st.d r12, p7+=16 | L1: st.d r14, p7, 8
  L0: st.d r16, p7+=16 | L1: st.d r18, p7, 8

; STORES OF EVERY SIZE, READ BACK
  L0: st.b r10, p4, 3
  L1: st.h r11, p4, 6
  L0: st.w r11, p4, 8
  L1: st.d r10, p4, 16
  L0: ld.d r20, p4, 0
  L1: ld.d r22, p4, 8
  L0: ld.d r24, p4, 16
  L0: lnop
  L0: lnop
  L0: lnop
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=8

; EXTERNAL AND DTCM ACCESSES MIXED IN A LOOP
  B: loop0 mixed_end, 20
{ A0: add r26, r26, 0x101 o0>A1 | A1: add r26, r26, 0x101 d0>A0 }
  L0: st.w r26, p4+=4 | L1: st.w r26, p7+=4
mixed_end:
  L0: ld.w r27, p4, -4 | L1: ld.w r28, p7, -4
  L0: lnop
  L0: lnop
  L0: lnop
  L0: st.d r26, p7+=8
  B: halt

.org EXTERNAL
  .dword 0x80ff7f01c3a55a3c, 0x0123456789abcdef
