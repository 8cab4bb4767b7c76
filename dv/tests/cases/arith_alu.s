.equ OUT, 0x20000
.equ TABLE, 0x21000

; OPERANDS
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0+=16 | L1: ld.d r4, p0, 8
  L0: ld.d r6, p0+=16 | L1: ld.d r8, p0, 8
  L0: ld.d r10, p0+=16 | L1: ld.d r12, p0, 8
  L0: ld.d r14, p0+=16 | L1: ld.d r16, p0, 8

; TWO-OPERAND ALU
{ A0: add r20, r7, r16 o0>A1
  A1: add r20, r7, r16 d0>A0
  A2: add r21, r5, r3 o1>A3
  A3: add r21, r5, r3 d1>A2 }
{ A1: add r22, r6, r4 o2>A2
  A2: add r22, r6, r4 d2>A1
  A3: add r23, r8, r9 o3>A0
  A0: add r23, r8, r9 d3>A3 }
{ A0: add r24, r6, r6 o4>A2
  A2: add r24, r6, r6 d4>A0
  A1: add r25, r14, r8 o5>A3
  A3: add r25, r14, r8 d5>A1 }
{ A2: add r26, r2, r6 o6>A0
  A0: add r26, r2, r6 d6>A2 }
{ A0: sub r27, r7, r16 o7>A3
  A3: sub r27, r7, r16 d7>A0
  A2: sub r28, r5, r3 o8>A1
  A1: sub r28, r5, r3 d8>A2 }
{ A1: sub r29, r6, r4 o9>A0
  A0: sub r29, r6, r4 d9>A1
  A3: sub r30, r8, r9 o10>A2
  A2: sub r30, r8, r9 d10>A3 }
{ A0: sub r31, r6, r6 o11>A1
  A1: sub r31, r6, r6 d11>A0
  A2: sub r32, r14, r8 o12>A3
  A3: sub r32, r14, r8 d12>A2 }
{ A1: sub r33, r2, r6 o13>A2
  A2: sub r33, r2, r6 d13>A1 }
{ A0: adds r34, r7, r16 o14>A2
  A2: adds r34, r7, r16 d14>A0
  A1: adds r35, r5, r3 o15>A3
  A3: adds r35, r5, r3 d15>A1 }
{ A2: adds r36, r6, r4 o0>A0
  A0: adds r36, r6, r4 d0>A2
  A3: adds r37, r8, r9 o1>A1
  A1: adds r37, r8, r9 d1>A3 }
{ A0: adds r38, r6, r6 o2>A3
  A3: adds r38, r6, r6 d2>A0
  A2: adds r39, r14, r8 o3>A1
  A1: adds r39, r14, r8 d3>A2 }
{ A1: adds r40, r2, r6 o4>A0
  A0: adds r40, r2, r6 d4>A1 }
{ A0: subs r41, r7, r16 o5>A1
  A1: subs r41, r7, r16 d5>A0
  A2: subs r42, r5, r3 o6>A3
  A3: subs r42, r5, r3 d6>A2 }
{ A1: subs r43, r6, r4 o7>A2
  A2: subs r43, r6, r4 d7>A1
  A3: subs r44, r8, r9 o8>A0
  A0: subs r44, r8, r9 d8>A3 }
{ A0: subs r45, r6, r6 o9>A2
  A2: subs r45, r6, r6 d9>A0
  A1: subs r46, r14, r8 o10>A3
  A3: subs r46, r14, r8 d10>A1 }
{ A2: subs r47, r2, r6 o11>A0
  A0: subs r47, r2, r6 d11>A2 }
{ A0: and r48, r7, r16 o12>A3
  A3: and r48, r7, r16 d12>A0
  A2: and r49, r5, r3 o13>A1
  A1: and r49, r5, r3 d13>A2 }
{ A1: and r50, r6, r4 o14>A0
  A0: and r50, r6, r4 d14>A1
  A3: and r51, r8, r9 o15>A2
  A2: and r51, r8, r9 d15>A3 }
{ A0: and r52, r6, r6 o0>A1
  A1: and r52, r6, r6 d0>A0
  A2: and r53, r14, r8 o1>A3
  A3: and r53, r14, r8 d1>A2 }
{ A1: and r54, r2, r6 o2>A2
  A2: and r54, r2, r6 d2>A1 }
{ A0: or r55, r7, r16 o3>A2
  A2: or r55, r7, r16 d3>A0
  A1: or r56, r5, r3 o4>A3
  A3: or r56, r5, r3 d4>A1 }
{ A2: or r57, r6, r4 o5>A0
  A0: or r57, r6, r4 d5>A2
  A3: or r58, r8, r9 o6>A1
  A1: or r58, r8, r9 d6>A3 }
{ A0: or r59, r6, r6 o7>A3
  A3: or r59, r6, r6 d7>A0 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A1: or r20, r14, r8 o8>A0
  A0: or r20, r14, r8 d8>A1
  A3: or r21, r2, r6 o9>A2
  A2: or r21, r2, r6 d9>A3 }
{ A0: xor r22, r7, r16 o10>A1
  A1: xor r22, r7, r16 d10>A0
  A2: xor r23, r5, r3 o11>A3
  A3: xor r23, r5, r3 d11>A2 }
{ A1: xor r24, r6, r4 o12>A2
  A2: xor r24, r6, r4 d12>A1
  A3: xor r25, r8, r9 o13>A0
  A0: xor r25, r8, r9 d13>A3 }
{ A0: xor r26, r6, r6 o14>A2
  A2: xor r26, r6, r6 d14>A0
  A1: xor r27, r14, r8 o15>A3
  A3: xor r27, r14, r8 d15>A1 }
{ A2: xor r28, r2, r6 o0>A0
  A0: xor r28, r2, r6 d0>A2 }
{ A0: andn r29, r7, r16 o1>A3
  A3: andn r29, r7, r16 d1>A0
  A2: andn r30, r5, r3 o2>A1
  A1: andn r30, r5, r3 d2>A2 }
{ A1: andn r31, r6, r4 o3>A0
  A0: andn r31, r6, r4 d3>A1
  A3: andn r32, r8, r9 o4>A2
  A2: andn r32, r8, r9 d4>A3 }
{ A0: andn r33, r6, r6 o5>A1
  A1: andn r33, r6, r6 d5>A0
  A2: andn r34, r14, r8 o6>A3
  A3: andn r34, r14, r8 d6>A2 }
{ A1: andn r35, r2, r6 o7>A2
  A2: andn r35, r2, r6 d7>A1 }
{ A0: cmpeq r36, r7, r16 o8>A2
  A2: cmpeq r36, r7, r16 d8>A0
  A1: cmpeq r37, r5, r3 o9>A3
  A3: cmpeq r37, r5, r3 d9>A1 }
{ A2: cmpeq r38, r6, r4 o10>A0
  A0: cmpeq r38, r6, r4 d10>A2
  A3: cmpeq r39, r8, r9 o11>A1
  A1: cmpeq r39, r8, r9 d11>A3 }
{ A0: cmpeq r40, r6, r6 o12>A3
  A3: cmpeq r40, r6, r6 d12>A0
  A2: cmpeq r41, r14, r8 o13>A1
  A1: cmpeq r41, r14, r8 d13>A2 }
{ A1: cmpeq r42, r2, r6 o14>A0
  A0: cmpeq r42, r2, r6 d14>A1 }
{ A0: cmplt r43, r7, r16 o15>A1
  A1: cmplt r43, r7, r16 d15>A0
  A2: cmplt r44, r5, r3 o0>A3
  A3: cmplt r44, r5, r3 d0>A2 }
{ A1: cmplt r45, r6, r4 o1>A2
  A2: cmplt r45, r6, r4 d1>A1
  A3: cmplt r46, r8, r9 o2>A0
  A0: cmplt r46, r8, r9 d2>A3 }
{ A0: cmplt r47, r6, r6 o3>A2
  A2: cmplt r47, r6, r6 d3>A0
  A1: cmplt r48, r14, r8 o4>A3
  A3: cmplt r48, r14, r8 d4>A1 }
{ A2: cmplt r49, r2, r6 o5>A0
  A0: cmplt r49, r2, r6 d5>A2 }
{ A0: cmpltu r50, r7, r16 o6>A3
  A3: cmpltu r50, r7, r16 d6>A0
  A2: cmpltu r51, r5, r3 o7>A1
  A1: cmpltu r51, r5, r3 d7>A2 }
{ A1: cmpltu r52, r6, r4 o8>A0
  A0: cmpltu r52, r6, r4 d8>A1
  A3: cmpltu r53, r8, r9 o9>A2
  A2: cmpltu r53, r8, r9 d9>A3 }
{ A0: cmpltu r54, r6, r6 o10>A1
  A1: cmpltu r54, r6, r6 d10>A0
  A2: cmpltu r55, r14, r8 o11>A3
  A3: cmpltu r55, r14, r8 d11>A2 }
{ A1: cmpltu r56, r2, r6 o12>A2
  A2: cmpltu r56, r2, r6 d12>A1 }
{ A0: min r57, r7, r16 o13>A2
  A2: min r57, r7, r16 d13>A0
  A1: min r58, r5, r3 o14>A3
  A3: min r58, r5, r3 d14>A1 }
{ A2: min r59, r6, r4 o15>A0
  A0: min r59, r6, r4 d15>A2 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: min r20, r8, r9 o0>A3
  A3: min r20, r8, r9 d0>A0
  A2: min r21, r6, r6 o1>A1
  A1: min r21, r6, r6 d1>A2 }
{ A1: min r22, r14, r8 o2>A0
  A0: min r22, r14, r8 d2>A1
  A3: min r23, r2, r6 o3>A2
  A2: min r23, r2, r6 d3>A3 }
{ A0: max r24, r7, r16 o4>A1
  A1: max r24, r7, r16 d4>A0
  A2: max r25, r5, r3 o5>A3
  A3: max r25, r5, r3 d5>A2 }
{ A1: max r26, r6, r4 o6>A2
  A2: max r26, r6, r4 d6>A1
  A3: max r27, r8, r9 o7>A0
  A0: max r27, r8, r9 d7>A3 }
{ A0: max r28, r6, r6 o8>A2
  A2: max r28, r6, r6 d8>A0
  A1: max r29, r14, r8 o9>A3
  A3: max r29, r14, r8 d9>A1 }
{ A2: max r30, r2, r6 o10>A0
  A0: max r30, r2, r6 d10>A2 }
{ A0: minu r31, r7, r16 o11>A3
  A3: minu r31, r7, r16 d11>A0
  A2: minu r32, r5, r3 o12>A1
  A1: minu r32, r5, r3 d12>A2 }
{ A1: minu r33, r6, r4 o13>A0
  A0: minu r33, r6, r4 d13>A1
  A3: minu r34, r8, r9 o14>A2
  A2: minu r34, r8, r9 d14>A3 }
{ A0: minu r35, r6, r6 o15>A1
  A1: minu r35, r6, r6 d15>A0
  A2: minu r36, r14, r8 o0>A3
  A3: minu r36, r14, r8 d0>A2 }
{ A1: minu r37, r2, r6 o1>A2
  A2: minu r37, r2, r6 d1>A1 }
{ A0: maxu r38, r7, r16 o2>A2
  A2: maxu r38, r7, r16 d2>A0
  A1: maxu r39, r5, r3 o3>A3
  A3: maxu r39, r5, r3 d3>A1 }
{ A2: maxu r40, r6, r4 o4>A0
  A0: maxu r40, r6, r4 d4>A2
  A3: maxu r41, r8, r9 o5>A1
  A1: maxu r41, r8, r9 d5>A3 }
{ A0: maxu r42, r6, r6 o6>A3
  A3: maxu r42, r6, r6 d6>A0
  A2: maxu r43, r14, r8 o7>A1
  A1: maxu r43, r14, r8 d7>A2 }
{ A1: maxu r44, r2, r6 o8>A0
  A0: maxu r44, r2, r6 d8>A1 }
{ A0: add2 r45, r7, r16 o9>A1
  A1: add2 r45, r7, r16 d9>A0
  A2: add2 r46, r5, r3 o10>A3
  A3: add2 r46, r5, r3 d10>A2 }
{ A1: add2 r47, r6, r4 o11>A2
  A2: add2 r47, r6, r4 d11>A1
  A3: add2 r48, r8, r9 o12>A0
  A0: add2 r48, r8, r9 d12>A3 }
{ A0: add2 r49, r6, r6 o13>A2
  A2: add2 r49, r6, r6 d13>A0
  A1: add2 r50, r14, r8 o14>A3
  A3: add2 r50, r14, r8 d14>A1 }
{ A2: add2 r51, r2, r6 o15>A0
  A0: add2 r51, r2, r6 d15>A2 }
{ A0: sub2 r52, r7, r16 o0>A3
  A3: sub2 r52, r7, r16 d0>A0
  A2: sub2 r53, r5, r3 o1>A1
  A1: sub2 r53, r5, r3 d1>A2 }
{ A1: sub2 r54, r6, r4 o2>A0
  A0: sub2 r54, r6, r4 d2>A1
  A3: sub2 r55, r8, r9 o3>A2
  A2: sub2 r55, r8, r9 d3>A3 }
{ A0: sub2 r56, r6, r6 o4>A1
  A1: sub2 r56, r6, r6 d4>A0
  A2: sub2 r57, r14, r8 o5>A3
  A3: sub2 r57, r14, r8 d5>A2 }
{ A1: sub2 r58, r2, r6 o6>A2
  A2: sub2 r58, r2, r6 d6>A1 }
{ A0: adds2 r59, r7, r16 o7>A2
  A2: adds2 r59, r7, r16 d7>A0 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A2: adds2 r20, r5, r3 o8>A0
  A0: adds2 r20, r5, r3 d8>A2
  A3: adds2 r21, r6, r4 o9>A1
  A1: adds2 r21, r6, r4 d9>A3 }
{ A0: adds2 r22, r8, r9 o10>A3
  A3: adds2 r22, r8, r9 d10>A0
  A2: adds2 r23, r6, r6 o11>A1
  A1: adds2 r23, r6, r6 d11>A2 }
{ A1: adds2 r24, r14, r8 o12>A0
  A0: adds2 r24, r14, r8 d12>A1
  A3: adds2 r25, r2, r6 o13>A2
  A2: adds2 r25, r2, r6 d13>A3 }
{ A0: subs2 r26, r7, r16 o14>A1
  A1: subs2 r26, r7, r16 d14>A0
  A2: subs2 r27, r5, r3 o15>A3
  A3: subs2 r27, r5, r3 d15>A2 }
{ A1: subs2 r28, r6, r4 o0>A2
  A2: subs2 r28, r6, r4 d0>A1
  A3: subs2 r29, r8, r9 o1>A0
  A0: subs2 r29, r8, r9 d1>A3 }
{ A0: subs2 r30, r6, r6 o2>A2
  A2: subs2 r30, r6, r6 d2>A0
  A1: subs2 r31, r14, r8 o3>A3
  A3: subs2 r31, r14, r8 d3>A1 }
{ A2: subs2 r32, r2, r6 o4>A0
  A0: subs2 r32, r2, r6 d4>A2 }

; ONE-OPERAND ALU AND SELECT
{ A0: abs r33, r4 o5>A3
  A3: abs r33, r4 d5>A0
  A2: abs r34, r6 o6>A1
  A1: abs r34, r6 d6>A2 }
{ A1: abs r35, r5 o7>A0
  A0: abs r35, r5 d7>A1
  A3: abs r36, r2 o8>A2
  A2: abs r36, r2 d8>A3 }
{ A0: abs r37, r8 o9>A1
  A1: abs r37, r8 d9>A0
  A2: abs r38, r16 o10>A3
  A3: abs r38, r16 d10>A2 }
{ A1: abss r39, r4 o11>A2
  A2: abss r39, r4 d11>A1
  A3: abss r40, r6 o12>A0
  A0: abss r40, r6 d12>A3 }
{ A0: abss r41, r5 o13>A2
  A2: abss r41, r5 d13>A0
  A1: abss r42, r2 o14>A3
  A3: abss r42, r2 d14>A1 }
{ A2: abss r43, r8 o15>A0
  A0: abss r43, r8 d15>A2
  A3: abss r44, r16 o0>A1
  A1: abss r44, r16 d0>A3 }
{ A0: sel r45, r7, r16, r2 o1>A3
  A3: sel r45, r7, r16, r2 d1>A0
  A2: sel r46, r7, r16, r3 o2>A1
  A1: sel r46, r7, r16, r3 d2>A2 }
{ A1: sel r47, r7, r16, r6 o3>A0
  A0: sel r47, r7, r16, r6 d3>A1
  A3: sel r48, r7, 0x1234, r3 o4>A2
  A2: sel r48, r7, 0x1234, r3 d4>A3 }

; IMMEDIATES
{ A0: add r49, r7, -5 o5>A1
  A1: add r49, r7, -5 d5>A0
  A2: add r50, r2, 131071 o6>A3
  A3: add r50, r2, 131071 d6>A2 }
{ A1: add r51, r2, -131072 o7>A2
  A2: add r51, r2, -131072 d7>A1
  A3: adds r52, r5, 1 o8>A0
  A0: adds r52, r5, 1 d8>A3 }
{ A0: subs r53, r6, 1 o9>A2
  A2: subs r53, r6, 1 d9>A0
  A1: and r54, r16, 65280 o10>A3
  A3: and r54, r16, 65280 d10>A1 }
{ A2: or r55, r2, -1 o11>A0
  A0: or r55, r2, -1 d11>A2
  A3: xor r56, r7, 131071 o12>A1
  A1: xor r56, r7, 131071 d12>A3 }
{ A0: cmplt r57, r4, 0 o13>A3
  A3: cmplt r57, r4, 0 d13>A0
  A2: cmpltu r58, r4, 0 o14>A1
  A1: cmpltu r58, r4, 0 d14>A2 }
{ A1: minu r59, r4, 7 o15>A0
  A0: minu r59, r4, 7 d15>A1 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  L0: st.d r28, p7+=16 | L1: st.d r30, p7, 8
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.d r48, p7+=16 | L1: st.d r50, p7, 8
  L0: st.d r52, p7+=16 | L1: st.d r54, p7, 8
  L0: st.d r56, p7+=16 | L1: st.d r58, p7, 8
{ A0: max r20, r6, -3 o0>A1
  A1: max r20, r6, -3 d0>A0
  A2: adds2 r21, r9, 1 o1>A3
  A3: adds2 r21, r9, 1 d1>A2 }
{ A1: subs2 r22, r8, 1 o2>A2
  A2: subs2 r22, r8, 1 d2>A1 }
{ A0: lui r23, 0x1234 o3>A2
  A2: lui r23, 0x1234 d3>A0
  A1: lui r24, 0xffff o4>A3
  A3: lui r24, 0xffff d4>A1 }
{ A2: lui r25, 0x8000 o5>A0
  A0: lui r25, 0x8000 d5>A2
  A3: lui r26, -1 o6>A1
  A1: lui r26, -1 d6>A3 }
{ A0: lui r27, 0 o7>A3
  A3: lui r27, 0 d7>A0 }
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.d r26, p7, 8
  B: halt

.org TABLE
.word 0x00000000, 0x00000001
.word 0xffffffff, 0x7fffffff
.word 0x80000000, 0x12345678
.word 0x80007fff, 0x7fff8000
.word 0xffff0001, 0x0000001f
.word 0x00000021, 0x0001000f
.word 0x4000c000, 0x00008000
.word 0xdeadbeef, 0x00000010
