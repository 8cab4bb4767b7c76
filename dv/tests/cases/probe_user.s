.equ OUT, 0x20000
.equ LOG, 0x20400
.equ EXT, 0x80000000

; SETUP, THEN DROP TO USER MODE WITH RTE AT DEPTH 0 (ESTATUS IS ZERO AFTER RESET)
  L0: pseti p7, OUT | L1: pseti p6, LOG
  L0: pseti p1, EXT
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 | A2: add r58, r0, user o1>A3 | A3: add r58, r0, user d1>A2 }
  B: csrw tvec, r59
  B: csrw epc, r58
  B: rte

; USER CODE: ALLOWED CSRS, THEN EVERY PRIVILEGED ACCESS ONCE
user:
  B: csrr r10, flags
  B: csrr r11, retired
  B: csrw flags, r0
  L0: st.w r10, p7+=4 | L1: st.w r11, p7, 4
  L0: ld.w r0, p7+=4 | B: bnop
  B: csrr r12, status
  B: csrw scratch, r0
  B: rte
  B: trfdrop 0
  B: csrr r13, hartid
  L0: st.w r2, p1, 0
  B: trap 0x77
  B: csrr r14, cycle
  B: halt

; HANDLER: LOG CAUSE, EPC, TVAL AND STATUS, SKIP THE FAULTING BUNDLE
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, estatus
  L0: st.w r50, p6+=4 | L1: st.w r51, p6, 4
  L0: st.w r52, p6+=8 | L1: st.w r53, p6, 4
  L0: ld.w r0, p6+=4
{ A0: sub r54, r50, 7 o2>A1 | A1: sub r54, r50, 7 d2>A0 | A2: add r55, r51, 6 o3>A3 | A3: add r55, r51, 6 d3>A2 }
  B: br.eqz r54, back
  B: csrw epc, r55
back:
  B: rte
