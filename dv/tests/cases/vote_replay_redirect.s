.equ OUT, 0x20100
.equ TABLE, 0x21000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop

; A MISPREDICTED BRANCH FOUR BUNDLES BEHIND THE VOTED ONE
; The cold BTB predicts the branch not taken. The branch is in E1 when the
; voted bundle reaches C, so it is discarded before it resolves, and the
; wrong-path bundle behind it in R is discarded and replayed as well. In the
; replay the branch resolves with that bundle in R.
branch_voted:
{ A0: add r10, r2, r3 o0>A1 | A1: add r10, r2, r3 d0>A0 }
  L0: lnop
  L0: lnop
  L0: lnop
  B: br.nez r2, branch_taken
{ A2: or r12, r2, r3 o1>A3 | A3: or r12, r2, r3 d1>A2 }
  L0: st.w r12, p7, 32
{ A2: xor r13, r2, r3 o1>A3 | A3: xor r13, r2, r3 d1>A2 }
  L0: st.w r13, p7, 36
branch_taken:
  L0: st.w r10, p7, 0
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop

; A LOOP SETUP FOUR BUNDLES BEHIND THE VOTED ONE
; LOOP restarts fetch at E1, in the replay with the first bundle of its body
; in R.
loop_voted:
{ A0: add r11, r2, r4 o0>A1 | A1: add r11, r2, r4 d0>A0 }
  L0: lnop
  L0: lnop
  L0: lnop
  B: loop0 loop_last, 3
{ A2: add r20, r20, r3 o1>A3 | A3: add r20, r20, r3 d1>A2 }
loop_last:
{ A2: add r21, r21, r4 o1>A3 | A3: add r21, r21, r4 d1>A2 }
  L0: st.w r11, p7, 4
  L0: st.d r20, p7, 8
  B: csrr r30, faultvec
  B: csrr r31, flogstat
  B: csrr r32, bucket0
  L0: st.d r30, p7, 16 | L1: st.w r32, p7, 24
  B: halt

.org TABLE
.word 0x12345678, 0x0badf00d
.word 0x5a5a0f0f, 0x00f1e2d3
