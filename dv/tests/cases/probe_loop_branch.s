.equ OUT, 0x20000

  L0: pseti p7, OUT

; EXIT BRANCH IN THE LAST BUNDLE, TAKEN IN THE FOURTH PASS
{ A0: add r21, r0, 4 o0>A1 | A1: add r21, r0, 4 d0>A0 }
  B: loop0 exit_end, 9
{ A0: sub r21, r21, 1 o1>A1 | A1: sub r21, r21, 1 d1>A0 | A2: add r1, r1, 1 o2>A3 | A3: add r1, r1, 1 d2>A2 }
exit_end:
  B: br.eqz r21, exit_done
exit_done:
  B: csrr r2, lc0
  L0: st.w r1, p7+=4 | L1: st.w r2, p7, 4
  L0: ld.w r0, p7+=4

; SAME BODY AGAIN, NOW WITH A TRAINED BRANCH TARGET BUFFER
{ A0: add r21, r0, 2 o0>A1 | A1: add r21, r0, 2 d0>A0 }
  B: loop0 exit2_end, 5
{ A0: sub r21, r21, 1 o1>A1 | A1: sub r21, r21, 1 d1>A0 | A2: add r3, r3, 1 o2>A3 | A3: add r3, r3, 1 d2>A2 }
exit2_end:
  B: br.eqz r21, exit2_done
exit2_done:
  B: csrr r4, lc0
  L0: st.w r3, p7+=4 | L1: st.w r4, p7, 4
  L0: ld.w r0, p7+=4

; ENTRY CLOSED AND REOPENED IN ONE BUNDLE ON OTHER SLOTS
  A0: mul r6, r2, r3 o5>A2
  A2: mul r6, r2, r3 d5>A0 | A1: mul r6, r4, r3 o5>A3
  A3: mul r6, r4, r3 d5>A1 | A0: mul r6, r2, r4 o5>A2
  A2: mul r6, r2, r4 d5>A0
  B: loop1 one_end, 7
one_end:
{ A1: add r7, r7, 1 o6>A3 | A3: add r7, r7, 1 d6>A1 }
  B: csrr r8, lc1
  L0: st.w r6, p7+=4 | L1: st.w r7, p7, 4
  L0: st.w r8, p7+=8

; NESTED ONE-BUNDLE INNER LOOP WITH A BRANCH OUT OF THE OUTER BODY
{ A0: add r22, r0, 0 o0>A1 | A1: add r22, r0, 0 d0>A0 }
  B: loop0 outer_end, 4
{ A0: add r22, r22, 1 o1>A1 | A1: add r22, r22, 1 d1>A0 }
  B: loop1 inner_end, 3
inner_end:
{ A2: add r9, r9, 1 o2>A3 | A3: add r9, r9, 1 d2>A2 }
{ A0: sub r23, r22, 3 o3>A1 | A1: sub r23, r22, 3 d3>A0 }
outer_end:
  B: br.eqz r23, outer_out
outer_out:
  B: csrr r10, lc0
  B: csrr r11, lc1
  L0: st.w r9, p7+=4 | L1: st.w r22, p7, 4
  L0: st.w r10, p7+=8 | L1: st.w r11, p7, 4

; CALL AND RETURN IN THE LAST BUNDLE OF A BODY
  B: loop0 call_end, 3
{ A0: add r12, r12, 1 o1>A1 | A1: add r12, r12, 1 d1>A0 }
call_end:
  B: call r40, leaf
  L0: st.w r12, p7+=4 | L1: st.w r13, p7, 4
  L0: ld.w r0, p7+=4
  B: halt

leaf:
{ A2: add r13, r13, 10 o2>A3 | A3: add r13, r13, 10 d2>A2 }
  B: jr r40
