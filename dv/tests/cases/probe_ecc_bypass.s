.equ OUT, 0x20000

; r5 AND a3 HOLD DOUBLE-BIT ERRORS FROM THE START (SEE THE ARGS FILE)
  L0: pseti p7, OUT

; OVERWRITTEN, THEN READ WHILE THE NEW VALUE IS STILL IN FLIGHT
{ A0: add r5, r0, 7 o0>A1 | A1: add r5, r0, 7 d0>A0 }
{ A2: add r6, r5, 1 o1>A3 | A3: add r6, r5, 1 d1>A2 }
  L0: st.w r6, p7+=4

; THE SAME FOR AN ACCUMULATOR (ACCW WITH CtlZero DOES NOT READ IT)
{ A0: accw a3, r6 zero o2>A1 | A1: accw a3, r6 zero d2>A0 }
{ A2: accr r7, a3 o3>A3 | A3: accr r7, a3 d3>A2 }
  L0: st.w r7, p7+=4
  B: halt
