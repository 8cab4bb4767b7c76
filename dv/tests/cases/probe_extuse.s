.equ OUT, 0x20000
.equ EXT, 0x80000000

; SETUP
  L0: pseti p1, EXT | L1: pseti p7, OUT

; EXTERNAL LOAD, CONSUMERS AT DISTANCE 3, 4 AND 5
  L0: ld.w r10, p1, 0
{ A0: add r11, r10, 1 o0>A1 | A1: add r11, r10, 1 d0>A0 }
  L0: st.w r11, p7+=4

  L0: ld.w r12, p1, 8
  B: bnop
{ A0: add r13, r12, 1 o1>A1 | A1: add r13, r12, 1 d1>A0 }
  L0: st.w r13, p7+=4

  L0: ld.w r14, p1, 16
  B: bnop
  B: bnop
{ A0: add r15, r14, 1 o2>A1 | A1: add r15, r14, 1 d2>A0 }
  L0: st.w r15, p7+=4

; STORE OF AN EXTERNALLY LOADED WORD AND A BRANCH ON IT
  L0: ld.w r16, p1, 24
  L0: st.w r16, p7+=4
  L0: ld.d r18, p1, 32
  B: br.nez r18, taken
  L0: st.w r0, p7+=4
taken:
  L0: st.d r18, p7+=8
  B: halt

.org EXT
.dword 0x00000000cafef00d, 0x0000000012345677, 0x0000000055aa55a9, 0x00000000deadbeef
.dword 0x0000000200000001
