.equ OUT, 0x20000

; r5 HOLDS A SINGLE-BIT ERROR FROM THE START (SEE THE ARGS FILE)
  L0: pseti p7, OUT

; WRONG-PATH READS OF r5 BEHIND A TAKEN BRANCH
  B: br skip
{ A0: add r6, r5, 1 o0>A1 | A1: add r6, r5, 1 d0>A0 }
  L0: st.w r5, p7+=4
skip:
  B: csrr r7, ecccount
  L0: st.w r7, p7+=4

; ONE USED READ
{ A0: add r8, r5, 1 o1>A1 | A1: add r8, r5, 1 d1>A0 }
  B: csrr r9, ecccount
  L0: st.w r8, p7+=4 | L1: st.w r9, p7, 4
  B: halt
