.equ LOG, 0x20000
.equ OUT, 0x20100
.equ TABLE, 0x21000
.equ DEVICE, 0x80000000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p6, LOG
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.w r59, p0, 16 | L1: pseti p7, OUT
  L0: pseti p5, DEVICE | L1: ld.w r60, p0, 20
  B: csrw tvec, r59
; no leak, so the buckets hold still
  B: csrw leakperiod, r0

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

; A VOTE MARKS A0'S ALU
marked:
{ A1: add r10, r2, r3 o0>A0 | A0: add r10, r2, r3 d0>A1 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: csrr r20, faultvec
  B: csrr r21, bucket0

; CLEARED FROM THE GROUND WHILE RUNNING
clear_wait:
  B: loop0 clear_wait_end, 600
clear_wait_end:
  L0: lnop
  B: csrr r22, faultvec
  B: csrr r23, faultperm
  B: csrr r24, bucket0
{ A1: add r11, r2, r4 o0>A0 | A0: add r11, r2, r4 d0>A1 }

; A2'S ALU RETIRED WHILE RUNNING, A3'S WHILE HALTED
retire_wait:
  B: loop0 retire_wait_end, 600
retire_wait_end:
  L0: lnop
  B: csrr r25, faultvec
  B: csrr r26, faultperm
halted_ground:
  B: halt
  B: csrr r27, faultvec
  B: csrr r28, faultperm
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; NO HEALTHY THIRD ALU: A FLIP IS RE-EXECUTED ON BOTH MEMBERS
no_third:
{ A1: xor r12, r2, r3 o1>A0 | A0: xor r12, r2, r3 d1>A1 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A1: sub r13, r12, r4 o0>A0 | A0: sub r13, r12, r4 d0>A1 }
  L0: st.d r10, p7, 0 | L1: st.d r12, p7, 8

; A SECOND GROUND COMMAND WHILE ONE WAITS
; The external load holds C, so the first command waits for its commit and
; lands on top of the FAULTVEC write of the same bundle.
ext_before:
  B: bnop
ext_load:
  L0: ld.w r30, p5, 0 | B: csrw faultvec, r60
  B: csrr r31, faultvec
  B: csrr r32, faultperm
{ A1: sll r33, r2, 4 o0>A0 | A0: sll r33, r2, 4 d0>A1 }

; VOTE STATE
; Read only by B and load-store syllables, so no marked operator is involved.
  B: csrr r34, flogstat
  B: csrr r35, bucket0
  B: csrr r36, bucket2
  B: csrr r37, bucket3
  L0: pseti p4, 1
  L0: pget r44, p4
  B: csrw flogsel, r44
  B: csrr r38, flogword1
  B: csrr r39, flogword2
  B: csrr r40, flogword3
  B: csrr r41, flogword4
  B: csrr r42, flogword5
  B: csrr r43, faultcount0_0
  B: csrr r45, faultcount1_1
  B: csrr r46, faultcount2_0
  B: csrr r47, faultcount3_0
  L0: st.d r20, p7, 16 | L1: st.d r22, p7, 24
  L0: st.d r24, p7, 32 | L1: st.d r26, p7, 40
  L0: st.d r30, p7, 48 | L1: st.d r32, p7, 56
  L0: st.d r34, p7, 64 | L1: st.d r36, p7, 72
  L0: st.d r38, p7, 80 | L1: st.d r40, p7, 88
  L0: st.d r42, p7, 96 | L1: st.d r46, p7, 104
  B: halt

; MACHINE-CHECK HANDLER
handler:
  B: csrr r50, cause
  B: csrr r51, mcause
  B: csrr r52, epc
  B: csrr r53, tval
  L0: st.d r50, p6, 0 | L1: st.d r52, p6, 8
  B: halt

.org TABLE
.word 0x12345678, 0x0badf00d
.word 0x5a5a0f0f, 0x00f1e2d3
.word handler, 0x1140

.org DEVICE
.word 0x0dec0de5, 0
