.equ ACK, 0x3fff8
.equ STACK, 0x21000
.equ COUNT, 0x20000
.equ TOTAL, 128
.equ IRQEN0, 0x070
.equ IRQEN1, 0x071

; SETUP
; All 64 sources enabled, every priority from 1 to 7 used by eight or more.
  L0: pseti p7, ACK | L1: pseti p5, STACK
  L0: pseti p4, COUNT | L1: pseti m7, 0xffffffff
  L0: pget r40, m7
  B: csrw IRQEN0, r40
  B: csrw IRQEN1, r40
  L0: pseti m0, 0x12345671 | L1: pseti m1, 0x23456712
  L0: pseti m2, 0x34567123 | L1: pseti m3, 0x45671234
  L0: pseti m4, 0x56712345 | L1: pseti m5, 0x67123456
  L0: pget r30, m0 | L1: pget r31, m1
  L0: pget r32, m2 | L1: pget r33, m3
  L0: pget r34, m4 | L1: pget r35, m5
  L0: pseti m0, 0x71234567 | L1: pseti m1, 0x17263544
  L0: pget r36, m0 | L1: pget r37, m1
  B: csrw 0x072, r30
  B: csrw 0x073, r31
  B: csrw 0x074, r32
  B: csrw 0x075, r33
  B: csrw 0x076, r34
  B: csrw 0x077, r35
  B: csrw 0x078, r36
  B: csrw 0x079, r37
  L0: st.w r0, p4, 0
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw status, r42

; WORK UNTIL EVERY RAISE IS HANDLED
; A split pair is open across most boundaries of the loop body.
main:
  B: loop0 work_end, 6
{ A2: add r10, r10, 3 o2>A3 | A0: xor r12, r12, r11 o3>A1 | A1: xor r12, r12, r11 d3>A0 }
{ A0: add r11, r11, 1 o4>A1 | A1: add r11, r11, 1 d4>A0 }
work_end:
{ A3: add r10, r10, 3 d2>A2 | L0: st.w r12, p4, 4 }
  L0: ld.w r20, p4, 0
{ A0: sub r21, r20, TOTAL o5>A1 | A1: sub r21, r20, TOTAL d5>A0 }
  B: br.nez r21, main
  B: halt

; HANDLER
; Counts itself with interrupts disabled, then lets higher priorities in
; for a while, then clears its source and returns.
.align 32
handler:
  L0: st.d r60, p5+=8
  L0: st.d r62, p5+=8
  B: csrr r60, epc
  B: csrr r61, estatus
  L0: st.d r60, p5+=8
  B: csrr r62, tval
  B: csrr r63, status
  L0: ld.w r60, p4, 0
{ A0: add r60, r60, 1 o6>A1 | A1: add r60, r60, 1 d6>A0
  A2: or r61, r63, 2 o7>A3 | A3: or r61, r63, 2 d7>A2 }
  L0: st.w r60, p4, 0
  B: csrw status, r61
  B: loop1 nest_end, 6
nest_end:
{ A0: add r60, r60, r62 o8>A1 | A1: add r60, r60, r62 d8>A0 }
  B: csrw status, r63
  L0: st.w r62, p7, 0
  L0: ld.d r60, p5, -8 | L1: ld.w r0, p5+=-8
  B: csrw epc, r60
  B: csrw estatus, r61
  L0: ld.d r62, p5, -8 | L1: ld.w r0, p5+=-8
  L0: ld.d r60, p5, -8 | L1: ld.w r0, p5+=-8
  B: rte
