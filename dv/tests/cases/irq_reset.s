.equ ACK, 0x3fff8
.equ IRQEN0, 0x070
.equ IRQEN1, 0x071
.equ IRQPEND0, 0x07a
.equ IRQPEND1, 0x07b

; Sources 0, 8 and 63 rise in the first cycle after rst_ni and stay high
; through the image load. They must be pending when the program starts and
; are then taken in priority order: 8 (6), 63 (4), 0 (2).
  L0: pseti p7, ACK | L1: pseti m7, 0x40000000
  L0: pseti m6, 0x101 | L1: pseti m5, 0x80000000
  L0: pget r40, m7 | L1: pget r41, m6
  L0: pget r42, m5
{ A0: add r43, r0, 2 o0>A1 | A1: add r43, r0, 2 d0>A0
  A2: add r44, r0, 6 o1>A3 | A3: add r44, r0, 6 d1>A2 }
  B: csrw 0x072, r43
  B: csrw 0x073, r44
  B: csrw 0x079, r40
  B: csrw IRQEN0, r41
  B: csrw IRQEN1, r42
{ A0: add r59, r0, handler o2>A1 | A1: add r59, r0, handler d2>A0
  A2: add r45, r0, 3 o3>A3 | A3: add r45, r0, 3 d3>A2 }
  B: csrw tvec, r59

; A missing request traps with code 0xbad, which the test does not allow.
  B: csrr r1, IRQPEND0
  B: csrr r2, IRQPEND1
{ A0: sub r3, r1, r41 o4>A1 | A1: sub r3, r1, r41 d4>A0
  A2: sub r4, r2, r42 o5>A3 | A3: sub r4, r2, r42 d5>A2 }
  B: br.nez r3, missing
  B: br.nez r4, missing
  B: csrw status, r45
  B: loop0 wait_last, 60
wait_last:
  B: bnop
  B: halt
missing:
  B: trap 0xbad
  B: halt

.align 32
handler:
  B: csrr r50, tval
  B: csrr r51, estatus
  L0: st.w r50, p7, 0
  B: rte
