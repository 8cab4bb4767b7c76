.equ LOG, 0x20000

{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  L0: pseti p6, LOG

; A CORRECTED WORD IN THE MIDDLE OF A LOOP BODY
  B: loop0 body_end, 6
{ A0: add r2, r2, 3 o0>A1 | A1: add r2, r2, 3 d0>A0 }
single_bundle:
{ A2: add r3, r3, r2 o1>A3 | A3: add r3, r3, r2 d1>A2 | L0: lnop }
body_end:
{ A0: xor r4, r4, r3 o0>A1 | A1: xor r4, r4, r3 d0>A0 }
  L0: st.d r2, p6+=16 | L1: st.w r4, p6, 8
  B: csrr r5, ecccount
  L0: st.w r5, p6+=8

; AN UNCORRECTABLE WORD, MACHINE CHECK WHEN ITS BUNDLE REACHES C
{ A2: add r6, r0, 1 o1>A3 | A3: add r6, r0, 1 d1>A2 }
double_bundle:
{ A0: add r7, r0, 2 o0>A1 | A1: add r7, r0, 2 d0>A0 | L0: st.w r6, p6, 0 }
  L0: st.w r7, p6, 4
  B: halt

; HANDLER
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, mcause
  L0: st.d r50, p6+=16 | L1: st.d r52, p6, 8
  B: halt
