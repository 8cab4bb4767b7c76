.equ ACK, 0x3fff8
.equ STACK, 0x21000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072
.equ IRQACT0, 0x07c

; SOURCES
; A = 1 at priority 2, E = 2 at 1, B = 3 and D = 4 at 5, C = 5 at 7.
; A raises E (lower) and then B (higher) with interrupts enabled, B raises
; D (equal) and then C (higher). Only B and C preempt, so C runs three deep.
; D follows B once B returns to A's level, and E follows A.
  L0: pseti p7, ACK | L1: pseti p5, STACK
  L0: pseti m7, 0x00755120 | L1: pseti m6, 0x3e
  L0: pget r40, m7 | L1: pget r41, m6
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42

{ A0: add r1, r0, 0x101 o2>A1 | A1: add r1, r0, 0x101 d2>A0 }
  L0: st.w r1, p7, 0
  B: loop0 main_end, 40
{ A0: add r2, r2, 1 o3>A1 | A1: add r2, r2, 1 d3>A0 }
main_end:
  B: bnop
  B: csrr r3, status
  B: csrr r4, IRQACT0
  B: halt

; HANDLER
; Saves r60 to r63, EPC and ESTATUS on the stack in p5, so it can be
; interrupted once it sets the interrupt enable again.
.align 32
handler:
  L0: st.d r60, p5+=8
  L0: st.d r62, p5+=8
  B: csrr r60, epc
  B: csrr r61, estatus
  L0: st.d r60, p5+=8
  B: csrr r62, tval
  B: csrr r63, status
  B: csrr r60, IRQACT0
{ A0: sub r60, r62, 1 o10>A1 | A1: sub r60, r62, 1 d10>A0
  A2: sub r61, r62, 3 o11>A3 | A3: sub r61, r62, 3 d11>A2 }
  B: br.eqz r60, on_a
  B: br.eqz r61, on_b
  B: br done

on_a:
{ A0: add r60, r0, 0x102 o12>A1 | A1: add r60, r0, 0x102 d12>A0
  A2: or r61, r63, 2 o13>A3 | A3: or r61, r63, 2 d13>A2 }
  L0: st.w r60, p7, 0
  B: csrw status, r61
  B: loop1 lower_end, 12
lower_end:
  B: bnop
{ A0: add r60, r0, 0x103 o14>A1 | A1: add r60, r0, 0x103 d14>A0 }
  L0: st.w r60, p7, 0
  B: loop1 higher_end, 12
higher_end:
  B: bnop
  B: br done

on_b:
{ A0: add r60, r0, 0x104 o15>A1 | A1: add r60, r0, 0x104 d15>A0
  A2: or r61, r63, 2 o4>A3 | A3: or r61, r63, 2 d4>A2 }
  L0: st.w r60, p7, 0
  B: csrw status, r61
  B: loop1 equal_end, 12
equal_end:
  B: bnop
{ A0: add r60, r0, 0x105 o5>A1 | A1: add r60, r0, 0x105 d5>A0 }
  L0: st.w r60, p7, 0
  B: loop1 top_end, 12
top_end:
  B: bnop

done:
  B: csrw status, r63
  L0: st.w r62, p7, 0
  L0: ld.d r60, p5, -8 | L1: ld.w r0, p5+=-8
  B: csrw epc, r60
  B: csrw estatus, r61
  L0: ld.d r62, p5, -8 | L1: ld.w r0, p5+=-8
  L0: ld.d r60, p5, -8 | L1: ld.w r0, p5+=-8
  B: rte
