.equ OUT, 0x21000

; Same-bundle pairs on every slot and class, so that each ground command
; moves the write of a pair to the other member from the next bundle on.
  L0: pseti p1, OUT
{ A0: add r1, r0, 0x123 o0>A1 | A1: add r1, r0, 0x123 d0>A0 | A2: add r2, r0, 7 o1>A3 | A3: add r2, r0, 7 d1>A2 }
  B: loop0 ground_last, 300
{ A0: add r1, r1, r2 o2>A1 | A1: add r1, r1, r2 d2>A0 | A2: sll r3, r1, 3 o3>A3 | A3: sll r3, r1, 3 d3>A2 }
{ A1: mul r4, r1, r2 o4>A2 | A2: mul r4, r1, r2 d4>A1 | A3: xor r5, r5, r3 o5>A0 | A0: xor r5, r5, r3 d5>A3 }
ground_last:
  L0: st.w r4, p1+=4 | L1: st.w r5, p1, 0x800
  L0: st.w r1, p1, 0
last:
  B: halt
