.equ OUT, 0x21000

; Split pairs stay open across bundles in every iteration: the originals of
; pair 1 and 2 sit two bundles ahead of their duplicates, the MAC pair one
; bundle ahead, so every boundary of the body has an entry open.
  L0: pseti p1, OUT
{ A0: add r1, r0, 7 o0>A1 | A1: add r1, r0, 7 d0>A0 }
{ A0: accw a1, r1 zero o3>A1 | A1: accw a1, r1 zero d3>A0 }
  B: loop0 pairs_last, 40
pairs_first:
  A0: add r6, r1, 5 o1>A1 | A3: sll r8, r1, 2 o2>A2
pairs_mac:
  A2: mac a1, r1, r1 o4>A3 | L0: st.w r1, p1+=4
pairs_middle:
  A3: mac a1, r1, r1 d4>A2 | A0: add r9, r1, 1 o5>A1 | A1: add r9, r1, 1 d5>A0
pairs_close:
  A1: add r6, r1, 5 d1>A0 | A2: sll r8, r1, 2 d2>A3
pairs_last:
{ A0: add r1, r6, r8 o6>A1 | A1: add r1, r6, r8 d6>A0 | L0: st.w r9, p1, 0x400 }
{ A0: accr r10, a1 o7>A1 | A1: accr r10, a1 d7>A0 }
  L0: st.w r1, p1+=4 | L1: st.w r10, p1, 4
last:
  B: halt
