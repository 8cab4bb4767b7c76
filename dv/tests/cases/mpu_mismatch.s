.equ AREA, 0x24000
.equ CODE, 0x3000
.equ MPUCTL, 0x083

; The ALU of A0 is stuck, so every A0 and A1 pair mismatches. Each bundle
; below holds such a pair beside an MPU fault: a denied store, a denied
; load, a fetch across into a line without execute permission, and for
; contrast an allowed load.
  L0: pseti p2, AREA | L1: pseti m0, AREA
  L0: pseti m1, CODE+0x20
  L0: pget r40, m0 | L1: pget r41, m1
{ A2: add r46, r0, 0x80 o0>A3 | A3: add r46, r0, 0x80 d0>A2 }
{ A2: add r59, r0, handler o1>A3 | A3: add r59, r0, handler d1>A2 }
{ A2: add r56, r0, 1 o2>A3 | A3: add r56, r0, 1 d2>A2 }
{ A2: add r27, r0, 24 o3>A3 | A3: add r27, r0, 24 d3>A2 }
  B: csrw tvec, r59
  B: csrw 0x084, r40
  B: csrw 0x085, r40
  B: csrw 0x086, r46
  B: csrw 0x088, r41
  B: csrw 0x089, r41
  B: csrw 0x08a, r46
  B: csrw MPUCTL, r56

{ A0: add r10, r10, 5 o4>A1 | A1: add r10, r10, 5 d4>A0 | L0: st.w r10, p2, 0 | B: bnop }
{ A0: add r11, r11, 5 o5>A1 | A1: add r11, r11, 5 d5>A0 | L0: ld.w r12, p2, 4 | B: bnop }
{ A0: add r13, r13, 5 o6>A1 | A1: add r13, r13, 5 d6>A0 | L0: ld.w r12, p2, 0x40 | B: bnop }
  B: call r30, crosses
  B: csrr r14, mcause
  B: halt

; HANDLER
; A fetch fault returns to the caller in r30, anything else skips the
; four-syllable bundle.
.align 32
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, mcause
{ A2: sub r54, r50, 8 o7>A3 | A3: sub r54, r50, 8 d7>A2 }
{ A2: add r55, r51, r27 o8>A3 | A3: add r55, r51, r27 d8>A2 }
  B: br.eqz r54, fetch_fault
  B: csrw epc, r55
  B: rte
fetch_fault:
  B: csrw epc, r30
  B: rte

.org CODE+0x14
crosses:
{ A0: add r15, r15, 1 o9>A1 | A1: add r15, r15, 1 d9>A0 | B: jr r30 }
