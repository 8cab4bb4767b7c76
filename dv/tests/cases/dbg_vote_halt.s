.equ OUT, 0x20000

; The ALU of A0 is stuck, so the A0 and A1 pair of every pass mismatches
; and is voted on A2. The FAULTVEC write at the top of each pass clears the
; mark, so every pass votes again. The debug script writes its command one
; cycle later in each pass, from before the vote to well after it.
  L0: pseti p6, OUT
{ A2: add r20, r0, 0x35 o0>A3 | A3: add r20, r0, 0x35 d0>A2 }

  B: loop0 pass_end, 32
pass:
  B: csrw faultvec, r0
{ A0: add r10, r10, 0x11 o1>A1 | A1: add r10, r10, 0x11 d1>A0 }
{ A2: add r11, r10, 1 o2>A3 | A3: add r11, r10, 1 d2>A2 }
{ A2: xor r12, r12, r11 o3>A3 | A3: xor r12, r12, r11 d3>A2 }
{ A2: add r13, r12, r20 o4>A3 | A3: add r13, r12, r20 d4>A2 }
{ A2: sub r14, r13, r11 o5>A3 | A3: sub r14, r13, r11 d5>A2 }
  L0: st.w r10, p6+=4 | L1: st.w r12, p6, 0x100
{ A2: or r15, r14, r20 o6>A3 | A3: or r15, r14, r20 d6>A2 }
{ A2: add r16, r15, r13 o7>A3 | A3: add r16, r15, r13 d7>A2 }
{ A2: xor r17, r16, r10 o8>A3 | A3: xor r17, r16, r10 d8>A2 }
{ A2: add r18, r17, r11 o9>A3 | A3: add r18, r17, r11 d9>A2 }
pass_end:
  L0: st.w r18, p6, 0x200 | L1: st.w r16, p6, 0x300

  L0: st.w r17, p6, 0 | L1: st.w r15, p6, 4
  B: halt
