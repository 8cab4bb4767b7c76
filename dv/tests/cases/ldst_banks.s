.equ OUT, 0x20000
.equ AREA, 0x24000

; Addresses 64 bytes apart share a bank, 8 bytes apart do not.
  L0: pseti p0, AREA | L1: pseti p1, AREA + 0x40
  L0: pseti p2, AREA + 0x800 | L1: pseti p3, AREA + 0x808
  L0: pseti p7, OUT | L1: pseti m1, 0x40
{ A0: add r2, r0, 0x123 o0>A1 | A1: add r2, r0, 0x123 d0>A0 }

; STORES FROM BOTH SLOTS TO ONE BANK, THEN TO NEIGHBOUR BANKS
  B: loop0 fill_end, 48
{ A0: add r2, r2, 0x111 o0>A1 | A1: add r2, r2, 0x111 d0>A0
  A2: sub r3, r0, r2 o1>A3 | A3: sub r3, r0, r2 d1>A2 }
  L0: st.w r2, p0+=m1 | L1: st.w r3, p1+=m1
fill_end:
  L0: st.h r2, p2+=8 | L1: st.h r3, p3+=8

; LOADS FROM BOTH SLOTS TO ONE BANK, DIFFERENT ROWS AND THE SAME ROW
  L0: pseti p0, AREA | L1: pseti p1, AREA + 0x40
  B: loop0 read_end, 48
  L0: ld.w r4, p0+=m1 | L1: ld.w r5, p1+=m1
  L0: ld.w r6, p0, -0x40 | L1: ld.w r7, p0, -0x3c
read_end:
{ A0: add r8, r8, r4 o0>A1 | A1: add r8, r8, r4 d0>A0
  A2: add r9, r9, r5 o1>A3 | A3: add r9, r9, r5 d1>A2 }
  L0: st.d r8, p7+=8

; STRIDED STORES AND LOADS THAT FILL THE STORE BUFFER ON ONE BANK
  L0: pseti p0, AREA + 0x1000 | L1: pseti p1, AREA + 0x1000
  L0: pseti m2, 0x100
  B: loop0 stride_end, 64
{ A0: add r10, r10, 7 o0>A1 | A1: add r10, r10, 7 d0>A0 }
  L0: st.w r10, p0+=m2 | L1: st.w r10, p1, 0x80
  L0: st.d r10, p0, 0x40 | L1: ld.w r11, p1+=m2
stride_end:
  L0: ld.d r12, p0, -0x100 | L1: ld.w r14, p1, -0x80

; A DOUBLEWORD LOAD PARTLY COVERED BY A BUFFERED WORD STORE
  L0: st.w r10, p0, 0
  L0: ld.d r16, p0, 0
  L1: st.h r11, p0, 12
  L0: ld.d r18, p0, 8
  L0: lnop
  L0: lnop
  L0: st.d r12, p7+=16 | L1: st.d r14, p7, 8
  L0: st.d r16, p7+=16 | L1: st.d r18, p7, 8
  B: halt
