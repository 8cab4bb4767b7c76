.equ LOG, 0x20000

{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  L0: pseti p6, LOG

; TRAP AND RTE IN TURN, DEPTH BACK TO ZERO EACH TIME
  B: loop0 flat_end, 3
{ A0: add r2, r2, 1 o0>A1 | A1: add r2, r2, 1 d0>A0 }
flat_end:
  B: trap 0x10

; NESTED TRAPS UNTIL THE DEPTH OVERFLOWS INTO A MACHINE CHECK
{ A0: add r3, r0, 1 o0>A1 | A1: add r3, r0, 1 d0>A0 }
  B: trap 0x20
  B: halt

; HANDLER
; Logs CAUSE, EPC, TVAL and STATUS. A trap code of 0x20 traps again from
; inside the handler, and a machine check halts.
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, status
  L0: st.d r50, p6+=16 | L1: st.d r52, p6, 8
{ A0: sub r54, r50, 6 o0>A1 | A1: sub r54, r50, 6 d0>A0
  A2: sub r55, r52, 0x20 o1>A3 | A3: sub r55, r52, 0x20 d1>A2 }
  B: br.eqz r54, stop
  B: br.eqz r55, nest
  B: rte
nest:
  B: trap 0x20
stop:
  B: csrr r56, mcause
  L0: st.w r56, p6+=8
  B: halt
