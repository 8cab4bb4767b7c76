.equ ACK, 0x3fff8
.equ OUT, 0x20100
.equ TABLE, 0x21000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; A0 and A2 are stuck at different values and FAULTVEC marks the ALU of A3,
; so the vote of the A0 and A1 pair in every pass runs on A2, finds no
; majority and ends in machine check 11. Source 2 is raised one cycle later
; in each pass, so that the request arrives before the voted bundle reaches
; C, while it is voted and after the machine check. The handler moves EPC
; past the voted bundle and returns, and the interrupt that stayed pending is
; taken there. Setup and handler keep to the B slot, the load-store slots
; and the pair of A1 and the marked A3.
  L0: pseti p0, TABLE | L1: pseti p7, ACK
  L0: ld.w r59, p0, 16 | L1: ld.w r58, p0, 20
  L0: ld.w r57, p0, 24 | L1: ld.w r56, p0, 28
  L0: ld.d r2, p0, 0 | L1: pseti p6, OUT
  L0: pseti m7, 0x500 | L1: pseti m6, 0x4
  L0: pget r40, m7 | L1: pget r41, m6
  L0: pseti m5, 3 | L1: pseti m4, 2
  L0: pget r42, m5 | L1: pget r43, m4
  B: csrw tvec, r59
  B: csrw faultvec, r58
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42

  B: loop0 pass_last, 14
raise_at:
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
before_k:
  B: bnop
k:
{ A0: add r10, r2, r3 o0>A1 | A1: add r10, r2, r3 d0>A0 }
after_k:
  L0: st.w r44, p6+=4
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
pass_last:
  B: bnop
  B: csrr r30, faultvec
  B: csrr r31, flogstat
  B: csrr r32, faultcount0_0
  L0: st.d r30, p6, 0 | L1: st.w r32, p6, 8
  B: halt

; HANDLER
; A machine check resumes after the voted bundle, an interrupt drops its
; source. r44 counts the interrupts.
.align 32
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, mcause
{ A1: sub r53, r50, 9 o1>A3 | A3: sub r53, r50, 9 d1>A1 }
  B: br.eqz r53, interrupt
  L0: st.w r52, p6, 0x80
  B: csrw epc, r57
  B: rte
interrupt:
{ A1: add r44, r44, 1 o2>A3 | A3: add r44, r44, 1 d2>A1 }
  L0: st.w r43, p7, 0
  B: rte

.org TABLE
.word 0x12345678, 0x0badf00d
.word 0x5a5a0f0f, 0x00f1e2d3
.word handler, 0x1000
.word after_k, 0
