.equ OUT, 0x20100
.equ DATA, 0x22000
.equ DENY, 0x23000
.equ EXTERNAL, 0x80000000
.equ MPUBASE0, 0x080
.equ MPULIMIT0, 0x081
.equ MPUCFG0, 0x082
.equ MPUCTL, 0x083

; SETUP
; MPU region 0 is one granule at DENY that allows nothing, and everything
; else keeps the supervisor default. Each variant flips one generator in
; one of the labelled bundles below.
  L0: pseti p1, DATA | L1: pseti p2, DATA + 0x40 | L2: pseti p3, DATA + 0x80
  L0: pseti p4, OUT | L1: pseti p5, EXTERNAL | L2: pseti p6, DATA + 0x100
  L0: pseti m7, DENY | L1: pseti m6, 0x80 | L2: pseti m5, 1
  L0: pget r40, m7 | L1: pget r41, m6 | L2: pget r42, m5
  B: csrw MPUBASE0, r40
  B: csrw MPULIMIT0, r40
  B: csrw MPUCFG0, r41
  B: csrw MPUCTL, r42
{ A0: add r20, r0, 0x1234 o0>A1 | A1: add r20, r0, 0x1234 d0>A0
  A2: add r21, r0, 0x5678 o1>A3 | A3: add r21, r0, 0x5678 d1>A2 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; HELD E1, LOAD FROM THE BANK
; Three loads of one bank and three rows hold the bundle in E1 for two more
; cycles, and the flip of the L0 copy lands in one of the three.
held_bank:
  L0: ld.w r10, p1, 0 | L1: ld.w r11, p2, 0 | L2: ld.w r12, p3, 0

; HELD E1, LOAD FROM THE STORE BUFFER
; Loads of two other rows of its bank keep the store at DATA + 0x100 in the
; buffer, and the load of its word meets two loads of one bank that hold E1.
  L0: st.w r20, p6, 0
  L1: ld.w r13, p2, 0x80 | L2: ld.w r14, p3, 0x80
  L1: ld.w r13, p2, 0x40 | L2: ld.w r14, p3, 0x40
  L1: ld.w r13, p2, 0x80 | L2: ld.w r14, p3, 0x80
  L1: ld.w r13, p2, 0x40 | L2: ld.w r14, p3, 0x40
  L1: ld.w r13, p2, 0x80 | L2: ld.w r14, p3, 0x80
held_sb:
  L0: ld.w r15, p6, 0 | L1: ld.w r16, p2, 0x08 | L2: ld.w r17, p3, 0x48

; A LOAD AND A STORE OF ONE BUNDLE TO ONE WORD
same_bundle:
  L0: ld.w r18, p1, 0x10 | L1: st.w r20, p1, 0x10

; AN OLDER STORE TO THE WORD STILL IN THE BUFFER
  L2: st.w r21, p1, 0x18
  L1: ld.w r13, p2, 0x58 | L2: ld.w r14, p3, 0x58
  L1: ld.w r13, p2, 0x98 | L2: ld.w r14, p3, 0x98
  L1: ld.w r13, p2, 0x58 | L2: ld.w r14, p3, 0x58
older_store:
  L0: ld.w r19, p1, 0x18

; FAULTY ADDRESSES
; A flip makes the address of one copy misaligned, denied by the MPU,
; external beside the external load of L1, or the word with a double error.
; The exception of the voted attempt must be dropped.
misaligned:
  L0: ld.w r22, p1, 0x20
denied:
  L0: ld.w r23, p1, 0x08
ext_pair:
  L0: ld.w r24, p1, 0x30 | L1: ld.w r25, p5, 0
ecc_word:
  L0: ld.w r26, p1, 0x38
  B: bnop
  B: bnop
  B: bnop
  L0: st.d r10, p4+=24 | L1: st.d r12, p4, 8 | L2: st.d r14, p4, 16
  L0: st.d r16, p4+=24 | L1: st.d r18, p4, 8 | L2: st.d r22, p4, 16
  L0: st.d r24, p4+=24 | L1: st.w r26, p4, 8
  B: csrr r30, faultvec
  B: csrr r31, flogstat
  B: csrr r32, 0x0a0
  B: csrr r33, 0x0a3
  B: halt

.org DATA
  .dword 0x80ff7f01c3a55a3c, 0x0123456789abcdef, 0xfedcba9876543210, 0x8000000080000000
  .dword 0x7fffffff7fffffff, 0xffffffff00000001, 0x1122334455667788, 0x99aabbccddeeff00
  .dword 0x0f1e2d3c4b5a6978, 0x8796a5b4c3d2e1f0, 0x2468ace013579bdf, 0xfdb97531eca86420
  .dword 0x5555aaaa3333cccc, 0x0000ffff1111eeee, 0x7777888899996666, 0x4444bbbb2222dddd
  .dword 0x0a0b0c0d01020304, 0x1a1b1c1d11121314, 0x2a2b2c2d21222324, 0x3a3b3c3d31323334
  .dword 0x4a4b4c4d41424344, 0x5a5b5c5d51525354, 0x6a6b6c6d61626364, 0x7a7b7c7d71727374
  .dword 0x8a8b8c8d81828384, 0x9a9b9c9d91929394, 0xaaabacada1a2a3a4, 0xbabbbcbdb1b2b3b4
  .dword 0xcacbcccdc1c2c3c4, 0xdadbdcddd1d2d3d4, 0xeaebecede1e2e3e4, 0xfafbfcfdf1f2f3f4
