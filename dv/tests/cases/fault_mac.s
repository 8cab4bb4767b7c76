.equ LOG, 0x20000
.equ OUT, 0x20100
.equ TABLE, 0x21000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p6, LOG
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.w r59, p0, 16 | L1: pseti p7, OUT
  B: csrw tvec, r59

; CSRW discards the bundles behind it, and the slots still compute on the
; operands those bundles left in R. The padding keeps every flip target out
; of that window, because a flip is matched on a value.
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; FIRST USE OF EACH MAC
; A0 and A1 hold a same-bundle pair, A2 a split original and A3 its duplicate.
; The first operation on every slot uses both lanes.
same:
{ A0: mul2q r10, r2, r3 o0>A1 | A1: mul2q r10, r2, r3 d0>A0 }
forward:
{ A0: mac2s a1, r2, r4 zero o1>A1 | A1: mac2s a1, r2, r4 zero d1>A0 | A2: cmacr a2, r3, r5 zero o2>A3 }
split_dup:
{ A3: cmacr a2, r3, r5 zero d2>A2 | A1: mul r11, r3, r4 o3>A2 }
  L0: lnop
  B: bnop
late_dup:
{ A2: mul r11, r3, r4 d3>A1 | L0: st.w r10, p7, 0 }

; ACCUMULATOR CHAIN, SPLIT AND SAME-BUNDLE
; A bundle held in D shows its operands in E1 one cycle early, so the flip
; targets below are kept clear of interlock holds.
  B: bnop
  B: bnop
chain:
  A3: mac a1, r11, r5 o4>A0
chain_dup:
  A0: mac a1, r11, r5 d4>A3
{ A1: cmaci a1, r2, r3 o5>A2 | A2: cmaci a1, r2, r3 d5>A1 }
{ A2: mac a1, r4, r5 neg o6>A3 | A3: mac a1, r4, r5 neg d6>A2 }
reads:
{ A0: accr r12, a1 o7>A1 | A1: accr r12, a1 d7>A0 | A2: accrh r13, a1 o8>A3 | A3: accrh r13, a1 d8>A2 }
{ A0: accr r14, a2 o9>A2 | A2: accr r14, a2 d9>A0 }
  L0: st.d r10, p7, 8 | L1: st.d r12, p7, 16
  L0: st.w r14, p7, 24

; END
  B: csrr r60, trfopen
  L0: st.w r60, p7, 32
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

; MACHINE-CHECK HANDLER
; Uses only the B and load-store slots, so a stuck operator cannot reach it.
handler:
  B: csrr r50, cause
  B: csrr r51, mcause
  B: csrr r52, epc
  B: csrr r53, tval
  L0: st.d r50, p6, 0 | L1: st.d r52, p6, 8
  B: csrr r54, trfopen
  L0: st.w r54, p6, 16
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

.org TABLE
.word 0x12345678, 0x8badf00d
.word 0x5a5a0f0f, 0x40f1e2d3
.word handler
