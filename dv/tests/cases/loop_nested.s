.equ OUT, 0x20000

  L0: pseti p7, OUT

; NESTED LOOPS, INNER BODY IN THE MIDDLE OF THE OUTER ONE
  B: loop0 outer_end, 5
{ A0: add r1, r1, 1 o0>A1 | A1: add r1, r1, 1 d0>A0 }
  B: loop1 inner_end, 7
{ A0: add r2, r2, r1 o0>A1 | A1: add r2, r2, r1 d0>A0 }
inner_end:
{ A2: add r3, r3, 2 o1>A3 | A3: add r3, r3, 2 d1>A2 }
{ A0: add r4, r4, r3 o0>A1 | A1: add r4, r4, r3 d0>A0 }
outer_end:
{ A2: xor r5, r5, r4 o1>A3 | A3: xor r5, r5, r4 d1>A2 }
  L0: st.d r2, p7+=16 | L1: st.d r4, p7, 8

; BOTH LOOPS END ON ONE BUNDLE
  B: loop0 both_end, 3
{ A0: add r6, r6, 1 o0>A1 | A1: add r6, r6, 1 d0>A0 }
  B: loop1 both_end, 4
{ A0: add r7, r7, r6 o0>A1 | A1: add r7, r7, r6 d0>A0 }
both_end:
{ A2: add r8, r8, 1 o1>A3 | A3: add r8, r8, 1 d1>A2 }
  L0: st.d r6, p7+=8 | L1: st.w r8, p7, 8
  L0: lnop | L1: pget r9, p7

; FORWARD BRANCH INSIDE THE BODY
{ A0: add r10, r0, 0 o0>A1 | A1: add r10, r0, 0 d0>A0 }
  B: loop0 skip_end, 9
{ A0: add r10, r10, 1 o0>A1 | A1: add r10, r10, 1 d0>A0 }
{ A0: and r11, r10, 1 o0>A1 | A1: and r11, r10, 1 d0>A0 }
  B: br.eqz r11, skip_even
{ A2: add r12, r12, r10 o1>A3 | A3: add r12, r12, r10 d1>A2 }
skip_even:
  A0: add r13, r13, 1 o0>A1 | A1: add r13, r13, 1 d0>A0
skip_end:
  L0: st.w r13, p7+=8
  L0: st.d r12, p7+=8

; TAKEN BRANCH IN THE LAST BUNDLE WINS OVER THE LOOP-BACK
{ A0: add r14, r0, 6 o0>A1 | A1: add r14, r0, 6 d0>A0 }
  B: loop1 escape_end, 10
{ A0: sub r14, r14, 1 o0>A1 | A1: sub r14, r14, 1 d0>A0 }
{ A2: add r15, r15, 3 o1>A3 | A3: add r15, r15, 3 d1>A2 }
escape_end:
  B: br.eqz r14, escaped
  B: halt
escaped:
  B: csrr r16, lc1
  B: csrr r17, le1
  B: csrr r18, ls1
  L0: st.d r14, p7+=16 | L1: st.d r16, p7, 8
  L0: st.w r18, p7+=8

; PAIR IN THE LAST BUNDLE, ONE-BUNDLE BODY
  B: loop0 single_end, 11
single_end:
{ A0: add r19, r19, 7 o0>A1 | A1: add r19, r19, 7 d0>A0
  A2: add r20, r20, r19 o1>A3 | A3: add r20, r20, r19 d1>A2 }
  L0: st.w r19, p7+=8 | L1: st.w r20, p7, 4

; COUNTS FROM A REGISTER, ZERO AND ONE
{ A0: add r21, r0, 13 o0>A1 | A1: add r21, r0, 13 d0>A0 }
  B: loop1 byreg_end, r21
{ A0: add r22, r22, 1 o0>A1 | A1: add r22, r22, 1 d0>A0 }
byreg_end:
{ A2: add r23, r23, r22 o1>A3 | A3: add r23, r23, r22 d1>A2 }
  B: loop0 zero_end, 0
{ A0: add r24, r24, 1 o0>A1 | A1: add r24, r24, 1 d0>A0 }
zero_end:
  L0: lnop
  B: loop0 one_end, r0
{ A0: add r24, r24, 16 o0>A1 | A1: add r24, r24, 16 d0>A0 }
one_end:
  L0: lnop
  B: loop1 one_more_end, 1
{ A0: add r25, r25, 1 o0>A1 | A1: add r25, r25, 1 d0>A0 }
one_more_end:
  L0: lnop
  L0: st.d r22, p7+=16 | L1: st.d r24, p7, 8

; LOOP STATE AT THE END
  B: csrr r26, lc0
  B: csrr r27, le0
  B: csrr r28, ls0
  B: csrr r29, lc1
  L0: st.d r26, p7+=16 | L1: st.d r28, p7, 8
  B: halt
