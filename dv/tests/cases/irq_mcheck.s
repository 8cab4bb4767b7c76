.equ ACK, 0x3fff8
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; The ALUs of A0 and A1 are both marked by a ground command, and every
; pass ends in a bundle with a pair of the two, a machine check (MCAUSE 2).
; A mismatch would be voted instead. Source 2 is raised one cycle later in
; each pass, so in some pass the request reaches C together with that
; bundle. The bundle's own machine check must win, and the interrupt
; follows in the handler's place once it returns.
  L0: pseti p7, ACK
  L0: pseti m7, 0x500 | L1: pseti m6, 0x4
  L0: pget r40, m7 | L1: pget r41, m6
{ A2: add r59, r0, handler o0>A3 | A3: add r59, r0, handler d0>A2 }
{ A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42
{ A2: add r43, r0, 0x11 o0>A3 | A3: add r43, r0, 0x11 d0>A2 }
  B: csrw faultvec, r43
{ A2: add r20, r0, 0x102 o2>A3 | A3: add r20, r0, 0x102 d2>A2 }
{ A2: add r21, r0, 0x10000 o3>A3 | A3: add r21, r0, 0x10000 d3>A2 }

  B: loop1 outer_last, 16
  L0: st.w r20, p7, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
mismatch_at:
{ A0: add r10, r10, 0x11 o4>A1 | A1: add r10, r10, 0x11 d4>A0 }
  B: loop0 wait_last, 30
wait_last:
  B: bnop
outer_last:
{ A2: add r20, r20, r21 o7>A3 | A3: add r20, r20, r21 d7>A2 }
  B: halt

; HANDLER
; A machine check skips the mismatching bundle, an interrupt clears its
; source.
.align 32
handler:
  B: csrr r50, tval
  B: csrr r51, cause
  B: csrr r52, epc
{ A2: sub r53, r51, 9 o8>A3 | A3: sub r53, r51, 9 d8>A2 }
  B: br.eqz r53, interrupt
{ A2: add r54, r52, 12 o9>A3 | A3: add r54, r52, 12 d9>A2 }
  B: csrw epc, r54
  B: rte
interrupt:
{ A2: and r55, r50, 0xff o10>A3 | A3: and r55, r50, 0xff d10>A2 }
  L0: st.w r55, p7, 0
  B: rte
