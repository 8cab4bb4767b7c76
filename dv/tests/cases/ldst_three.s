.equ OUT, 0x20000
.equ TABLE, 0x21000
.equ SCRATCH, 0x22000
.equ FILL, 0x23000

  L0: pseti p0, TABLE | L1: pseti p7, OUT | L2: pseti p1, SCRATCH
{ A0: lui r60, 0xa5c3 o0>A1 | A1: lui r60, 0xa5c3 d0>A0
  A2: add r61, r0, 0x3c5a o1>A3 | A3: add r61, r0, 0x3c5a d1>A2 }
{ A0: add r62, r0, 0x7e o0>A1 | A1: add r62, r0, 0x7e d0>A0
  A2: add r63, r0, -2 o1>A3 | A3: add r63, r0, -2 d1>A2 }

; THREE LOADS OF ONE ROW
; One doubleword of one bank, so the three share one read.
  L0: ld.w r2, p0, 0 | L1: ld.w r3, p0, 4 | L2: ld.h r4, p0, 2
  L0: ld.d r6, p0, 8 | L1: ld.b r5, p0, 12 | L2: ld.w r8, p0, 8
  L0: ld.w r9, p0, 4 | L1: ld.w r10, p0, 4 | L2: ld.w r11, p0, 4

; THREE LOADS OF ONE BANK, THREE ROWS
; Each loser stalls E1 once, the winner of a bundle goes last in the next.
  L0: ld.w r12, p0, 0x40 | L1: ld.w r13, p0, 0x80 | L2: ld.w r14, p0, 0xc0
  L0: ld.w r15, p0, 0x44 | L1: ld.w r16, p0, 0x84 | L2: ld.w r17, p0, 0xc4
  L0: ld.d r18, p0, 0x100 | L1: ld.d r20, p0, 0x140 | L2: ld.d r22, p0, 0x180
  L1: ld.w r23, p0, 0x40 | L2: ld.w r24, p0, 0x80
  L0: ld.w r25, p0, 0xc0 | L2: ld.w r26, p0, 0x100

; THREE LOADS OF THREE BANKS
  L0: ld.w r27, p0, 0x10 | L1: ld.w r28, p0, 0x18 | L2: ld.w r29, p0, 0x20
  L0: ld.d r30, p0, 0x28 | L1: ld.d r32, p0, 0x30 | L2: ld.d r34, p0, 0x38
  L0: st.d r2, p7+=24 | L1: st.d r4, p7, 8 | L2: st.d r6, p7, 16
  L0: st.d r8, p7+=24 | L1: st.d r10, p7, 8 | L2: st.d r12, p7, 16
  L0: st.d r14, p7+=24 | L1: st.d r16, p7, 8 | L2: st.d r18, p7, 16
  L0: st.d r20, p7+=24 | L1: st.d r22, p7, 8 | L2: st.d r24, p7, 16
  L0: st.d r26, p7+=24 | L1: st.d r28, p7, 8 | L2: st.d r30, p7, 16
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8

; THREE STORES OF ONE BYTE
; The highest slot's byte is kept.
  L0: st.b r60, p1, 1 | L1: st.b r61, p1, 1 | L2: st.b r62, p1, 1
  L0: st.b r60, p1, 5 | L1: st.b r61, p1, 5
  L1: st.b r61, p1, 6 | L2: st.b r62, p1, 6
  L0: st.b r60, p1, 7 | L2: st.b r63, p1, 7

; THREE STORES OF ONE WORD
  L0: st.w r60, p1, 8 | L1: st.h r61, p1, 10 | L2: st.b r62, p1, 8
  L0: st.h r63, p1, 12 | L1: st.w r61, p1, 12 | L2: st.b r60, p1, 15
  L0: st.d r60, p1, 16 | L1: st.w r62, p1, 20 | L2: st.h r63, p1, 16

; THREE STORES OF THREE BANKS
  L0: st.w r60, p1, 0x48 | L1: st.w r61, p1, 0x50 | L2: st.w r62, p1, 0x58
  L0: st.d r60, p1, 0x60 | L1: st.d r62, p1, 0x68 | L2: st.h r63, p1, 0x70

; A LOAD AND A STORE OF ONE BUNDLE TO ONE BYTE
; The load reads the value from before the bundle, whatever the slots.
  L0: ld.bu r36, p1, 1 | L2: st.b r60, p1, 1
  L0: st.b r61, p1, 2 | L1: ld.b r37, p1, 2
  L1: st.w r62, p1, 8 | L2: ld.w r38, p1, 8
  L0: ld.d r40, p1, 16 | L1: st.b r63, p1, 17 | L2: ld.bu r39, p1, 17
  L0: ld.d r42, p1, 0 | L1: ld.d r44, p1, 8 | L2: ld.d r46, p1, 16
  L0: ld.d r48, p1, 0x48 | L1: ld.d r50, p1, 0x50 | L2: ld.d r52, p1, 0x58
  L0: ld.d r54, p1, 0x60 | L1: ld.d r56, p1, 0x68 | L2: ld.d r58, p1, 0x70
  L0: st.d r36, p7+=24 | L1: st.d r38, p7, 8 | L2: st.d r40, p7, 16
  L0: st.d r42, p7+=24 | L1: st.d r44, p7, 8 | L2: st.d r46, p7, 16
  L0: st.d r48, p7+=24 | L1: st.d r50, p7, 8 | L2: st.d r52, p7, 16
  L0: st.d r54, p7+=24 | L1: st.d r56, p7, 8 | L2: st.d r58, p7, 16

; STORE BUFFER FILLED BY THREE-STORE BUNDLES
; Nine doublewords in three bundles need more than the four entries, so the
; buffer drains with priority while the bundle waits at W. The rows are
; those of the DMA stream in the traffic variant.
  L0: pseti p2, FILL | L1: pseti p3, FILL + 0x48 | L2: pseti p4, FILL + 0x90
  B: loop0 fill_end, 8
  L0: st.d r60, p2+=8 | L1: st.d r62, p3+=8 | L2: st.w r61, p4+=8
  L0: st.w r62, p2+=8 | L1: st.d r60, p3+=8 | L2: st.d r62, p4+=8
fill_end:
  L0: st.h r63, p2+=8 | L1: st.b r60, p3+=8 | L2: st.d r60, p4+=8
  L0: pseti p2, FILL | L1: pseti p3, FILL + 0x48 | L2: pseti p4, FILL + 0x90
  L0: ld.d r2, p2, 0 | L1: ld.d r4, p3, 0x10 | L2: ld.d r6, p4, 0x20
  L0: ld.d r8, p2, 0x98 | L1: ld.d r10, p3, 0xa8 | L2: ld.d r12, p4, 0xb8
  L0: st.d r2, p7+=24 | L1: st.d r4, p7, 8 | L2: st.d r6, p7, 16
  L0: st.d r8, p7+=24 | L1: st.d r10, p7, 8 | L2: st.d r12, p7, 16
  B: halt

.org TABLE
  .dword 0x80ff7f01c3a55a3c, 0x0123456789abcdef, 0xfedcba9876543210, 0x8000000080000000
  .dword 0x7fffffff7fffffff, 0xffffffff00000001, 0x1122334455667788, 0x99aabbccddeeff00
  .dword 0x0f1e2d3c4b5a6978, 0x8796a5b4c3d2e1f0, 0x2468ace013579bdf, 0xfdb97531eca86420
  .dword 0x5555aaaa3333cccc, 0x0000ffff1111eeee, 0x7777888899996666, 0x4444bbbb2222dddd
  .dword 0x0a0b0c0d01020304, 0x1a1b1c1d11121314, 0x2a2b2c2d21222324, 0x3a3b3c3d31323334
  .dword 0x4a4b4c4d41424344, 0x5a5b5c5d51525354, 0x6a6b6c6d61626364, 0x7a7b7c7d71727374
  .dword 0x8a8b8c8d81828384, 0x9a9b9c9d91929394, 0xaaabacada1a2a3a4, 0xbabbbcbdb1b2b3b4
  .dword 0xcacbcccdc1c2c3c4, 0xdadbdcddd1d2d3d4, 0xeaebecede1e2e3e4, 0xfafbfcfdf1f2f3f4
  .dword 0x0c0c0c0c0c0c0c0c, 0x1d1d1d1d1d1d1d1d, 0x2e2e2e2e2e2e2e2e, 0x3f3f3f3f3f3f3f3f
