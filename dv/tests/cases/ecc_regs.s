.equ LOG, 0x20000

{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  L0: pseti p6, LOG

; A REGISTER WITH A CORRECTED ERROR, READ BY SEVERAL BUNDLES
{ A0: add r20, r10, 5 o0>A1 | A1: add r20, r10, 5 d0>A0 }
{ A2: add r21, r10, r10 o1>A3 | A3: add r21, r10, r10 d1>A2 }
  L0: st.w r10, p6+=8
  B: csrr r22, ecccount
  L0: st.d r20, p6+=16 | L1: st.w r22, p6, 8

; AN ACCUMULATOR WITH A CORRECTED ERROR
{ A0: accr r23, a3 o2>A1 | A1: accr r23, a3 d2>A0 }
{ A0: add r10, r0, 1 o0>A1 | A1: add r10, r0, 1 d0>A0 }
  B: csrr r24, ecccount
  L0: st.w r23, p6+=8 | L1: st.w r24, p6, 4

; A REGISTER WITH AN UNCORRECTABLE ERROR, MACHINE CHECK AT ITS FIRST READ
{ A2: add r25, r0, 9 o1>A3 | A3: add r25, r0, 9 d1>A2 }
{ A0: add r26, r11, r25 o0>A1 | A1: add r26, r11, r25 d0>A0 }
  L0: st.w r26, p6, 0
  B: halt

; HANDLER
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, mcause
  L0: st.d r50, p6+=16 | L1: st.d r52, p6, 8
  B: halt
