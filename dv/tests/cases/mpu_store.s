.equ AREA, 0x24000
.equ EXT, 0x80000000
.equ MPUCTL, 0x083
.equ DMA, 0x25000

; REGIONS
; 1 makes AREA to AREA+0x1f read-only, 2 does the same for EXT to EXT+0x1f,
; and 3 denies everything from EXT+0x20 to EXT+0x3f. 4 denies everything
; in DMA to DMA+0xfff, where the -dma variant runs DMA traffic that the MPU
; must not see.
  L0: pseti p2, AREA | L1: pseti p3, EXT
  L0: pseti m0, AREA | L1: pseti m1, EXT
  L0: pseti m2, EXT+0x20
  L0: pget r40, m0 | L1: pget r41, m1
  L0: pget r42, m2
  L0: pseti m4, DMA | L1: pseti m5, DMA+0xfe0
  L0: pget r43, m4 | L1: pget r44, m5
{ A0: add r46, r0, 0x90 o0>A1 | A1: add r46, r0, 0x90 d0>A0
  A2: add r47, r0, 0x80 o1>A3 | A3: add r47, r0, 0x80 d1>A2 }
{ A0: add r59, r0, handler o2>A1 | A1: add r59, r0, handler d2>A0
  A2: add r56, r0, 1 o3>A3 | A3: add r56, r0, 1 d3>A2 }
{ A0: add r27, r0, 6 o4>A1 | A1: add r27, r0, 6 d4>A0
  A2: add r2, r0, 0x5a5a o5>A3 | A3: add r2, r0, 0x5a5a d5>A2 }
{ A0: add r3, r0, -1 o6>A1 | A1: add r3, r0, -1 d6>A0 }
  B: csrw tvec, r59
  B: csrw 0x084, r40
  B: csrw 0x085, r40
  B: csrw 0x086, r46
  B: csrw 0x088, r41
  B: csrw 0x089, r41
  B: csrw 0x08a, r46
  B: csrw 0x08c, r42
  B: csrw 0x08d, r42
  B: csrw 0x08e, r47
  B: csrw 0x090, r43
  B: csrw 0x091, r44
  B: csrw 0x092, r47
  B: csrw MPUCTL, r56

; DTCM
; Allowed stores just outside the read-only granule fill the store buffer,
; then denied stores of every size hit the granule, one of them beside an
; allowed store in the same bundle, which must not land either.
  L0: st.d r2, p2, 0x20 | L1: st.w r3, p2, 0x28
  L0: st.w r2, p2, 0x18
  L0: st.b r2, p2, 0x1f
  L0: st.d r2, p2, 0x00
{ A0: add r27, r0, 12 o7>A1 | A1: add r27, r0, 12 d7>A0 }
  L0: st.w r3, p2, 0x30 | L1: st.h r3, p2, 0x08
  L0: st.w r3, p2, 0x34 | L1: ld.w r4, p2, 0x10
{ A0: add r27, r0, 6 o8>A1 | A1: add r27, r0, 6 d8>A0 }
  L0: ld.d r4, p2, 0x18
  L0: st.w r4, p2, 0x38

; AXI MASTER
; A denied external store and a denied external load never reach the bus.
; The allowed ones around them do.
  L0: ld.w r6, p3, 0x4
  L0: st.w r2, p3, 0x8
  L0: ld.w r7, p3, 0x24
  L0: st.d r2, p3, 0x28
  L0: st.w r6, p3, 0x100
  L0: ld.w r8, p3, 0x100
{ A0: add r27, r0, 12 o9>A1 | A1: add r27, r0, 12 d9>A0 }
  L0: st.w r3, p2, 0x3c | L1: st.w r3, p3, 0x10
{ A0: add r27, r0, 6 o10>A1 | A1: add r27, r0, 6 d10>A0 }
  B: csrr r9, tval
  B: halt

; HANDLER
; Skips r27 bytes.
.align 32
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
{ A0: add r55, r51, r27 o11>A1 | A1: add r55, r51, r27 d11>A0 }
  B: csrw epc, r55
  B: rte

.org AREA
.dword 0x0706050403020100, 0x0f0e0d0c0b0a0908, 0x1716151413121110, 0x1f1e1d1c1b1a1918
.org EXT
.dword 0xa0a0a0a0a0a0a0a0, 0xa1a1a1a1a1a1a1a1, 0xa2a2a2a2a2a2a2a2, 0xa3a3a3a3a3a3a3a3
.dword 0xb0b0b0b0b0b0b0b0, 0xb1b1b1b1b1b1b1b1, 0xb2b2b2b2b2b2b2b2, 0xb3b3b3b3b3b3b3b3
