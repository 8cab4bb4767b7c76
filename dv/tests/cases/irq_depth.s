.equ ACK, 0x3fff8
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072
.equ IRQACT0, 0x07c

; TRAP nests the handler down to trap depth 7. There interrupts are enabled
; and source 4 (priority 1) is raised, so its entry would need depth 8. It
; must become machine check 9 with the level and IRQACT unchanged.
  L0: pseti p7, ACK | L1: pseti m7, 0x10000
  L0: pget r40, m7
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r41, r0, 0x10 o1>A3 | A3: add r41, r0, 0x10 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: trap 1
  B: halt

.align 32
handler:
  B: csrr r50, cause
  B: csrr r51, status
{ A0: sub r52, r50, 6 o2>A1 | A1: sub r52, r50, 6 d2>A0
  A2: srl r53, r51, 4 o3>A3 | A3: srl r53, r51, 4 d3>A2 }
{ A0: and r53, r53, 7 o4>A1 | A1: and r53, r53, 7 d4>A0 }
{ A0: sub r54, r53, 7 o5>A1 | A1: sub r54, r53, 7 d5>A0 }
  B: br.eqz r52, machine_check
  B: br.nez r54, nest
{ A0: or r55, r51, 2 o6>A1 | A1: or r55, r51, 2 d6>A0
  A2: add r56, r0, 0x104 o7>A3 | A3: add r56, r0, 0x104 d7>A2 }
  B: csrw status, r55
  L0: st.w r56, p7, 0
  B: loop0 wait_last, 40
wait_last:
  B: bnop
  B: halt
nest:
  B: trap 1
  B: halt
machine_check:
  B: csrr r57, mcause
  B: csrr r58, IRQACT0
  B: csrr r60, 0x07a
  B: csrr r61, status
{ A0: add r56, r0, 4 o8>A1 | A1: add r56, r0, 4 d8>A0 }
  L0: st.w r56, p7, 0
  B: halt
