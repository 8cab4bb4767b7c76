.equ OUT, 0x20000

; The ALU of A0 is stuck at zero, so the A0 and A1 pair of every pass
; mismatches and is voted on A2, or on A3 once a ground command has retired
; the ALU of A2. FAULTVEC written back to zero at the start of each pass
; clears both. The leak is off, so that the buckets hold still between the
; ground command and the reads.
  L1: pseti p6, OUT
  B: csrw leakperiod, r0
{ A2: add r21, r0, 0x10000 o3>A3 | A3: add r21, r0, 0x10000 d3>A2 }

  B: loop1 outer_last, 45
pass:
  B: csrw faultvec, r0
voted:
{ A0: add r10, r10, 0x11 o4>A1 | A1: add r10, r10, 0x11 d4>A0 }
after_voted:
{ A2: add r11, r10, 1 o5>A3 | A3: add r11, r10, 1 d5>A2 }
{ A2: xor r12, r12, r11 o6>A3 | A3: xor r12, r12, r11 d6>A2 }
  L0: st.w r10, p6+=4 | L1: st.w r12, p6, 0x100
{ A3: sub r13, r12, r10 o7>A2 | A2: sub r13, r12, r10 d7>A3 }
  L0: st.w r13, p6, 0x200
  B: loop0 wait_last, 40
wait_last:
  B: bnop
outer_last:
{ A2: add r20, r20, r21 o8>A3 | A3: add r20, r20, r21 d8>A2 }
  L0: st.w r20, p6, 0
  B: halt
