.equ ACK, 0x3fff8
.equ STACK, 0x21000
.equ TABLE, 0x22000
.equ RESULT, 0x23000
.equ TOP, 57
.equ SPIN, 24
.equ IRQEN0, 0x070
.equ IRQEN1, 0x071
.equ IRQPRIO0, 0x072
.equ IRQACT0, 0x07c
.equ IRQACT1, 0x07d

; SOURCES
; Priority p is source 9p - 6: 3, 12, 21, 30, 39, 48 and 57. Source 60 is a
; second source at priority 1. Each handler raises the source one priority
; up and enables interrupts, so the handlers nest seven deep. The handler of
; 57 runs at trap depth 7, where a pair is voted, and raises 60, which every
; level holds off until the last RTE reaches level 0.
  L0: pseti p7, ACK | L1: pseti p5, STACK
  L0: pseti p6, TABLE | L1: pseti p4, RESULT
  L0: pseti m0, 0x40201008 | L1: pseti m1, 0x12010080
  L0: pget r40, m0 | L1: pget r41, m1
  L0: pseti m0, 0x00001000 | L1: pseti m1, 0x00020000
  L0: pget r42, m0 | L1: pget r43, m1
  L0: pseti m0, 0x00300000 | L1: pseti m1, 0x04000000
  L0: pget r44, m0 | L1: pget r45, m1
  L0: pseti m0, 0x50000000 | L1: pseti m1, 0x00010070
  L0: pget r46, m0 | L1: pget r49, m1
  L0: pseti m0, 0x00030103
  L0: pget r50, m0
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r48, r0, 6 o1>A3 | A3: add r48, r0, 6 d1>A2 }
{ A0: add r51, r0, 3 o2>A1 | A1: add r51, r0, 3 d2>A0 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r42
  B: csrw 0x073, r43
  B: csrw 0x074, r44
  B: csrw 0x075, r45
  B: csrw 0x076, r46
  B: csrw 0x078, r48
  B: csrw 0x079, r49
  B: csrw IRQEN0, r40
  B: csrw IRQEN1, r41
  B: csrw status, r51

; MAIN LOOP
; Source 3 rises three cycles after its doorbell store.
  L0: st.w r50, p7, 0
  B: loop0 main_end, 60
{ A0: add r2, r2, 1 o3>A1 | A1: add r2, r2, 1 d3>A0 }
main_end:
  B: bnop
  B: csrr r3, status
  B: csrr r4, IRQACT0
  B: csrr r5, IRQACT1
  L0: st.d r2, p4, 16 | L1: st.d r4, p4, 24
  B: halt

; HANDLER
; r56 to r63, EPC and ESTATUS go on the stack in p5 before interrupts are
; enabled again. The table gives the doorbell word that raises the next
; source, zero for none.
.align 32
handler:
  L0: st.d r56, p5, 8 | L1: st.d r58, p5+=16
  L0: st.d r60, p5, 8 | L1: st.d r62, p5+=16
  B: csrr r60, epc
  B: csrr r61, estatus
  B: csrr r62, tval
  B: csrr r63, status
  L0: st.d r60, p5+=8
{ A0: sll r56, r62, 3 o4>A1 | A1: sll r56, r62, 3 d4>A0
  A2: sub r58, r62, TOP o5>A3 | A3: sub r58, r62, TOP d5>A2 }
  L0: pset m6, r56
  L0: ld.w r57, p6+m6
  B: br.nez r58, raise_next

; Trap depth 7: a pair that the testbench flips on A1, IRQACT, STATUS, FLOGSTAT
; and FAULTVEC
vote_site:
{ A0: add r58, r62, 0x1a00 o6>A1 | A1: add r58, r62, 0x1a00 d6>A0 }
  B: csrr r59, IRQACT0
  L0: st.w r58, p4, 0 | L1: st.w r59, p4, 4
  B: csrr r59, IRQACT1
  B: csrr r58, status
  L0: st.w r59, p4, 8 | L1: st.w r58, p4, 12
  B: csrr r59, 0x02c
  B: csrr r58, 0x020
  L0: st.w r59, p4, 32 | L1: st.w r58, p4, 36

raise_next:
  B: br.eqz r57, enable
  L0: st.w r57, p7, 0
enable:
{ A0: or r58, r63, 2 o7>A1 | A1: or r58, r63, 2 d7>A0
  A2: add r59, r0, SPIN o8>A3 | A3: add r59, r0, SPIN d8>A2 }
  B: csrw status, r58
spin:
{ A0: sub r59, r59, 1 o9>A1 | A1: sub r59, r59, 1 d9>A0 }
  B: br.nez r59, spin

; Interrupts off, the source dropped at its device, then the frame restored
  B: csrw status, r63
  L0: st.w r62, p7, 0
  L0: ld.d r60, p5, -8 | L1: ld.w r0, p5+=-8
  B: csrw epc, r60
  B: csrw estatus, r61
  L0: ld.d r60, p5, -8 | L1: ld.d r62, p5, -16
  L0: ld.d r56, p5, -24 | L1: ld.d r58, p5, -32
  L0: ld.w r0, p5+=-32
  B: rte

; DOORBELL WORDS
; Line in bits 5:0, level in bit 8, delay in bits 31:16
.org TABLE + 3 * 8
.word 0x0003010c, 0
.org TABLE + 12 * 8
.word 0x00030115, 0
.org TABLE + 21 * 8
.word 0x0003011e, 0
.org TABLE + 30 * 8
.word 0x00030127, 0
.org TABLE + 39 * 8
.word 0x00030130, 0
.org TABLE + 48 * 8
.word 0x00030139, 0
.org TABLE + 57 * 8
.word 0x0003013c, 0
.org TABLE + 60 * 8
.word 0, 0
