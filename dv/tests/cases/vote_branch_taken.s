.equ LOG, 0x20000
.equ OUT, 0x20100
.equ TABLE, 0x21000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p6, LOG
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.w r59, p0, 16 | L1: pseti p7, OUT
  B: csrw tvec, r59

; Bundles discarded behind a CSRW still compute in E1, so flip targets stay
; clear of that window.
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; A VOTE IN THE BUNDLE OF A TAKEN BRANCH
; The voted pair and the branch share one bundle, so the redirect waits for
; the vote.
  A0: add r10, r2, r3 o0>A1 | A1: add r10, r2, r3 d0>A0
  L0: lnop
  L0: lnop
  L0: lnop
voted:
  A2: sub r11, r2, r4 o1>A3 | A3: sub r11, r2, r4 d1>A2 | B: br.nez r2, taken
wrong:
{ A0: or r12, r2, r3 o2>A1 | A1: or r12, r2, r3 d2>A0 }
  L0: st.w r12, p7, 32
taken:
  L0: st.d r10, p7, 0
{ A0: add r13, r10, r11 o3>A2 | A2: add r13, r10, r11 d3>A0 }
  L0: st.w r13, p7, 8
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
.word 0x12345678, 0x0badf00d
.word 0x5a5a0f0f, 0x00f1e2d3
.word handler, 0
