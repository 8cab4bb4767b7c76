.equ LOG, 0x20000

; SETUP ON A2 AND A3 ONLY
{ A2: add r59, r0, handler o0>A3 | A3: add r59, r0, handler d0>A2 }
  B: csrw tvec, r59
  L0: pseti p6, LOG

; Bundles discarded behind the CSRW still compute in E1, so the flipped
; operation is kept well behind it to stop the flip matching there.
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
{ A2: add r2, r0, 1000 o0>A3 | A3: add r2, r0, 1000 d0>A2
  L0: st.w r0, p6, 0x100 }
{ A2: add r3, r0, 234 o1>A3 | A3: add r3, r0, 234 d1>A2 }
{ A2: sll r4, r2, 4 o0>A3 | A3: sll r4, r2, 4 d0>A2 }

; SPLIT PAIR, ORIGINAL ON A2
split_original:
  A2: add r5, r2, r3 o2>A3
  L0: st.w r2, p6+=8
  A3: add r5, r2, r3 d2>A2

; SAME-BUNDLE PAIRS, A0 AND A1
{ A0: add r6, r2, r3 o3>A1 | A1: add r6, r2, r3 d3>A0 }
{ A1: sub r7, r6, r2 o4>A0 | A0: sub r7, r6, r2 d4>A1 }
{ A0: sll r8, r2, 3 o5>A1 | A1: sll r8, r2, 3 d5>A0 }
{ A0: mul r9, r2, r3 o6>A1 | A1: mul r9, r2, r3 d6>A0 }
  L0: st.d r6, p6+=8 | L1: st.d r8, p6, 8
; VOTE STATE
; Read only by B and load-store syllables, so no marked operator is involved.
  B: csrr r30, faultvec
  B: csrr r31, faultperm
  B: csrr r32, flogstat
  B: csrr r33, bucket0
  B: csrr r34, bucket1
  B: csrr r35, bucket2
  B: csrr r36, bucket3
  B: csrw flogsel, r0
  B: csrr r37, flogword1
  B: csrr r38, flogword2
  B: csrr r39, flogword3
  B: csrr r40, flogword4
  B: csrr r41, flogword5
  B: csrr r42, flogword6
  B: csrr r43, flogword7
  L0: pseti p5, 1
  L0: pget r44, p5
  B: csrw flogsel, r44
  B: csrr r45, flogword1
  B: csrr r46, flogword2
  B: csrr r47, flogword5
  B: csrr r15, faultcount0_0
  B: csrr r16, faultcount0_1
  B: csrr r17, faultcount0_2
  B: csrr r18, faultcount0_3
  B: csrr r19, faultcount1_0
  B: csrr r20, faultcount1_1
  B: csrr r21, faultcount1_2
  B: csrr r22, faultcount1_3
  B: csrr r23, faultcount2_0
  B: csrr r24, faultcount2_1
  B: csrr r25, faultcount2_2
  B: csrr r26, faultcount2_3
  B: csrr r27, faultcount3_0
  B: csrr r28, faultcount3_1
  B: csrr r29, faultcount3_2
  B: csrr r48, faultcount3_3
  B: halt

; HANDLER
; Logs the trap and halts, since the core cannot vote yet.
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, mcause
  L0: st.d r50, p6+=16 | L1: st.d r52, p6, 8
; VOTE STATE
; Read only by B and load-store syllables, so no marked operator is involved.
  B: csrr r30, faultvec
  B: csrr r31, faultperm
  B: csrr r32, flogstat
  B: csrr r33, bucket0
  B: csrr r34, bucket1
  B: csrr r35, bucket2
  B: csrr r36, bucket3
  B: csrw flogsel, r0
  B: csrr r37, flogword1
  B: csrr r38, flogword2
  B: csrr r39, flogword3
  B: csrr r40, flogword4
  B: csrr r41, flogword5
  B: csrr r42, flogword6
  B: csrr r43, flogword7
  L0: pseti p5, 1
  L0: pget r44, p5
  B: csrw flogsel, r44
  B: csrr r45, flogword1
  B: csrr r46, flogword2
  B: csrr r47, flogword5
  B: csrr r15, faultcount0_0
  B: csrr r16, faultcount0_1
  B: csrr r17, faultcount0_2
  B: csrr r18, faultcount0_3
  B: csrr r19, faultcount1_0
  B: csrr r20, faultcount1_1
  B: csrr r21, faultcount1_2
  B: csrr r22, faultcount1_3
  B: csrr r23, faultcount2_0
  B: csrr r24, faultcount2_1
  B: csrr r25, faultcount2_2
  B: csrr r26, faultcount2_3
  B: csrr r27, faultcount3_0
  B: csrr r28, faultcount3_1
  B: csrr r29, faultcount3_2
  B: csrr r48, faultcount3_3
  B: halt
