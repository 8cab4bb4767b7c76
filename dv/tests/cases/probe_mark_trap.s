.equ OUT, 0x20000

; SETUP
  L0: pseti p7, OUT
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 | A2: add r2, r0, 0x1234 o1>A3 | A3: add r2, r0, 0x1234 d1>A2 }
  B: csrw tvec, r59
{ A0: add r20, r0, 0x100 o2>A1 | A1: add r20, r0, 0x100 d2>A0 }

; SPLIT PAIR OPEN OVER A TRAP WHOSE HANDLER MARKS THE DUPLICATE'S ALU
  A1: add r10, r2, 5 o3>A2
  B: trap 1
  A2: add r10, r2, 5 d3>A1
{ A0: sub r11, r10, 1 o4>A3 | A3: sub r11, r10, 1 d4>A0 }
  L0: st.w r10, p7+=4 | L1: st.w r11, p7, 4
  L0: ld.w r0, p7+=4

; SPLIT PAIR OPEN OVER A TRAP WHOSE HANDLER MARKS THE ORIGINAL'S ALU
  A1: add r12, r2, 7 o5>A3
  B: trap 2
  A3: add r12, r2, 7 d5>A1
{ A0: xor r13, r12, r2 o6>A2 | A2: xor r13, r12, r2 d6>A0 }
  L0: st.w r12, p7+=4 | L1: st.w r13, p7, 4
  L0: ld.w r0, p7+=4
  B: csrr r14, faultvec
  L0: st.w r14, p7+=4
  B: halt

; HANDLER: FAULTVEC = r20 ON THE FIRST TRAP (A2 ALU), A1 ALU ON THE SECOND
handler:
  B: csrw faultvec, r20
{ A0: add r20, r0, 0x10 o7>A3 | A3: add r20, r0, 0x10 d7>A0 }
  B: rte
