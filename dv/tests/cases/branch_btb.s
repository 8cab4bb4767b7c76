.equ OUT, 0x20000

  L0: pseti p7, OUT

; BACKWARD LOOP, BRANCH IN ITS OWN BUNDLE
{ A0: add r1, r0, 40 o0>A1 | A1: add r1, r0, 40 d0>A0 }
back_top:
{ A0: add r2, r2, r1 o0>A1 | A1: add r2, r2, r1 d0>A0
  A2: sub r1, r1, 1 o1>A3 | A3: sub r1, r1, 1 d1>A2 }
  B: br.nez r1, back_top
  L0: st.w r2, p7+=8

; BACKWARD LOOP, BRANCH READS THE OLD COUNT IN THE SAME BUNDLE
{ A0: add r1, r0, 25 o0>A1 | A1: add r1, r0, 25 d0>A0 }
same_top:
{ A0: add r3, r3, r1 o0>A1 | A1: add r3, r3, r1 d0>A0
  A2: sub r1, r1, 1 o1>A3 | A3: sub r1, r1, 1 d1>A2
  B: br.gtz r1, same_top }
  L0: st.w r3, p7+=8

; EVERY CONDITION, TAKEN AND NOT TAKEN
{ A0: add r4, r0, -1 o0>A1 | A1: add r4, r0, -1 d0>A0
  A2: add r5, r0, 1 o1>A3 | A3: add r5, r0, 1 d1>A2 }
  B: br.eqz r4, cond_1
{ A0: add r10, r0, 1 o0>A1 | A1: add r10, r0, 1 d0>A0 }
cond_1:
  B: br.eqz r0, cond_2
{ A0: add r11, r0, 1 o0>A1 | A1: add r11, r0, 1 d0>A0 }
cond_2:
  B: br.nez r0, cond_3
{ A0: add r12, r0, 1 o0>A1 | A1: add r12, r0, 1 d0>A0 }
cond_3:
  B: br.nez r4, cond_4
{ A0: add r13, r0, 1 o0>A1 | A1: add r13, r0, 1 d0>A0 }
cond_4:
  B: br.ltz r4, cond_5
{ A0: add r14, r0, 1 o0>A1 | A1: add r14, r0, 1 d0>A0 }
cond_5:
  B: br.ltz r0, cond_6
{ A0: add r15, r0, 1 o0>A1 | A1: add r15, r0, 1 d0>A0 }
cond_6:
  B: br.gez r0, cond_7
{ A0: add r16, r0, 1 o0>A1 | A1: add r16, r0, 1 d0>A0 }
cond_7:
  B: br.gez r4, cond_8
{ A0: add r17, r0, 1 o0>A1 | A1: add r17, r0, 1 d0>A0 }
cond_8:
  B: br.gtz r5, cond_9
{ A0: add r18, r0, 1 o0>A1 | A1: add r18, r0, 1 d0>A0 }
cond_9:
  B: br.gtz r0, cond_10
{ A0: add r19, r0, 1 o0>A1 | A1: add r19, r0, 1 d0>A0 }
cond_10:
  B: br.lez r0, cond_11
{ A0: add r20, r0, 1 o0>A1 | A1: add r20, r0, 1 d0>A0 }
cond_11:
  B: br.lez r5, cond_12
{ A0: add r21, r0, 1 o0>A1 | A1: add r21, r0, 1 d0>A0 }
cond_12:
  B: br cond_13
{ A0: add r22, r0, 1 o0>A1 | A1: add r22, r0, 1 d0>A0 }
cond_13:
  L0: st.d r10, p7+=16 | L1: st.d r12, p7, 8
  L0: st.d r14, p7+=16 | L1: st.d r16, p7, 8
  L0: st.d r18, p7+=16 | L1: st.d r20, p7, 8
  L0: st.d r22, p7+=8

; ALTERNATING BRANCH, MISPREDICTED EVERY OTHER TIME
{ A0: add r1, r0, 30 o0>A1 | A1: add r1, r0, 30 d0>A0 }
alt_top:
{ A0: and r6, r1, 1 o0>A1 | A1: and r6, r1, 1 d0>A0
  A2: sub r1, r1, 1 o1>A3 | A3: sub r1, r1, 1 d1>A2 }
  B: br.eqz r6, alt_skip
{ A0: add r7, r7, r1 o0>A1 | A1: add r7, r7, r1 d0>A0 }
alt_skip:
{ A0: add r8, r8, 3 o0>A1 | A1: add r8, r8, 3 d0>A0 | B: br.nez r1, alt_top }
  L0: st.d r6, p7+=8 | L1: st.w r8, p7, 8
  L0: lnop | L1: pseti p6, 0

; CALL, CALLR AND JR, NESTED
  B: call r63, leaf_a
  L0: st.d r24, p7+=8
{ A0: add r9, r0, leaf_b + 1 o0>A1 | A1: add r9, r0, leaf_b + 1 d0>A0 }
  B: callr r62, r9
  L0: st.d r26, p7+=8
{ A0: add r1, r0, 12 o0>A1 | A1: add r1, r0, 12 d0>A0 }
call_top:
  B: call r63, leaf_a
{ A0: sub r1, r1, 1 o0>A1 | A1: sub r1, r1, 1 d0>A0 }
  B: br.nez r1, call_top
  L0: st.d r24, p7+=8
  B: br far_target

; ALIASING BRANCHES, 2 KiB APART, TAKEN IN TURN
alias_entry:
{ A0: add r1, r0, 20 o0>A1 | A1: add r1, r0, 20 d0>A0 }
alias_top:
{ A0: sub r1, r1, 1 o0>A1 | A1: sub r1, r1, 1 d0>A0 }
alias_branch:
  B: br alias_far
alias_back:
{ A0: add r28, r28, r1 o0>A1 | A1: add r28, r28, r1 d0>A0 }
  B: br.nez r1, alias_top
  L0: st.w r28, p7+=8
  L0: st.d r2, p7+=8
  B: halt

; SUBROUTINES
leaf_a:
{ A0: add r24, r24, 5 o0>A1 | A1: add r24, r24, 5 d0>A0
  A2: add r25, r25, r24 o1>A3 | A3: add r25, r25, r24 d1>A2 }
  B: jr r63

leaf_b:
{ A0: add r26, r0, 77 o0>A1 | A1: add r26, r0, 77 d0>A0 }
  B: call r61, leaf_c
{ A0: add r27, r27, 9 o0>A1 | A1: add r27, r27, 9 d0>A0 }
  B: jr r62

leaf_c:
{ A2: add r27, r0, 100 o1>A3 | A3: add r27, r0, 100 d1>A2 }
  B: jr r61

; TARGETS THAT CROSS A FETCH LINE
.org 0x0c1a
far_target:
{ A0: add r29, r0, 1 o0>A1 | A1: add r29, r0, 1 d0>A0
  A2: add r30, r0, 2 o1>A3 | A3: add r30, r0, 2 d1>A2
  L0: st.w r29, p7+=8 | L1: pseti p5, 0x1234 | B: br cross_two }

.org 0x0d3c
cross_two:
{ A0: add r31, r0, 3 o0>A1 | A1: add r31, r0, 3 d0>A0
  A2: add r32, r0, 4 o1>A3 | A3: add r32, r0, 4 d1>A2 | B: br alias_entry }

.org alias_branch + 0x800
alias_far:
  B: br alias_back
