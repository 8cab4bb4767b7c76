.equ ACK, 0x3fff8
.equ RUNS, 0x21000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072
.equ IRQPRIO1, 0x073
.equ IRQPEND0, 0x07a

; SOURCES
; A = 3 at priority 3, B = 12 at 6 and D = 9 at 1. In the first run the
; handler of A raises D, which its level holds off, and B 150 cycles later,
; which preempts it. The soft reset comes while A or B spins, with every line
; still high. RUNS in the DTCM outlives the reset, so the second run waits
; until IRQPEND shows all three and then takes B, A and D in priority order,
; each handler dropping its own line.
  L0: pseti p7, ACK | L1: pseti p6, RUNS
  L0: ld.w r20, p6, 0
  L0: pseti m7, 0x3000 | L1: pseti m6, 0x60010
  L0: pget r40, m7 | L1: pget r41, m6
  L0: pseti m5, 0x1208
  L0: pget r42, m5
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r45, r0, 3 o1>A3 | A3: add r45, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQPRIO1, r41
  B: csrw IRQEN0, r42
{ A0: add r21, r20, 1 o2>A1 | A1: add r21, r20, 1 d2>A0 }
  L0: st.w r21, p6, 0
  B: br.nez r20, second

; FIRST RUN
; A trap 0xbad at the end means that the soft reset never came.
{ A0: add r1, r0, 0x103 o3>A1 | A1: add r1, r0, 0x103 d3>A0 }
  L0: st.w r1, p7, 0
  B: csrw status, r45
  B: loop0 first_end, 1000
first_end:
  B: bnop
  B: trap 0xbad
  B: halt

; SECOND RUN
second:
  B: csrr r1, IRQPEND0
{ A0: and r2, r1, r42 o4>A1 | A1: and r2, r1, r42 d4>A0 }
{ A0: sub r3, r2, r42 o5>A1 | A1: sub r3, r2, r42 d5>A0 }
  B: br.nez r3, second
  B: csrw status, r45
  B: loop0 second_end, 60
second_end:
  B: bnop
  B: halt

; HANDLER
; r52 and r53 are scratch for every entry. A keeps its return state in r50,
; r51 and r55 and its count in r54, and B its count in r30, so that B can
; preempt A.
.align 32
handler:
  B: csrr r52, tval
  B: csrr r53, status
{ A0: sub r32, r52, 3 o6>A1 | A1: sub r32, r52, 3 d6>A0
  A2: sub r33, r52, 12 o7>A3 | A3: sub r33, r52, 12 d7>A2 }
  B: br.nez r20, drop
  B: br.eqz r32, on_a
  B: br.eqz r33, on_b
  B: br drop

on_a:
  B: csrr r50, epc
  B: csrr r51, estatus
{ A0: add r55, r53, 0 o8>A1 | A1: add r55, r53, 0 d8>A0
  A2: or r56, r53, 2 o9>A3 | A3: or r56, r53, 2 d9>A2 }
  L0: pseti m4, 0x96010c
  L0: pget r57, m4
{ A0: add r58, r0, 0x109 o10>A1 | A1: add r58, r0, 0x109 d10>A0 }
  L0: st.w r58, p7, 0
  L0: st.w r57, p7, 0
  B: csrw status, r56
{ A0: add r54, r0, 400 o11>A1 | A1: add r54, r0, 400 d11>A0 }
a_spin:
{ A0: sub r54, r54, 1 o12>A1 | A1: sub r54, r54, 1 d12>A0 }
  B: br.nez r54, a_spin
  B: csrw status, r55
{ A0: add r58, r0, 3 o13>A1 | A1: add r58, r0, 3 d13>A0 }
  L0: st.w r58, p7, 0
  B: csrw epc, r50
  B: csrw estatus, r51
  B: rte

on_b:
{ A0: add r30, r0, 400 o14>A1 | A1: add r30, r0, 400 d14>A0 }
b_spin:
{ A0: sub r30, r30, 1 o15>A1 | A1: sub r30, r30, 1 d15>A0 }
  B: br.nez r30, b_spin

drop:
  L0: st.w r52, p7, 0
  B: rte

.org RUNS
.word 0x00000000, 0x00000000
