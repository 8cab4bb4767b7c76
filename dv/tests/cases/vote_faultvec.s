.equ OUT, 0x20100
.equ TABLE, 0x21000

; A flip on the ALU of A0 in each section is voted on A2, marks that ALU and
; charges its bucket. A FAULTVEC write in the voted bundle or in a bundle
; that the vote discards lands on top of the mark: it clears the mark and
; the bucket of A0's ALU and sets its own bits with their permanence. The
; fault count and the record stay, and the record names A2 as the third
; slot, chosen before the write.

; SETUP
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.w r60, p0, 16 | L1: ld.w r61, p0, 20
  L0: pseti m5, 1 | L1: pseti m4, 2
  L0: pget r62, m5 | L1: pget r63, m4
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

; WRITE IN THE VOTED BUNDLE
in_k:
{ A0: add r10, r2, r3 o0>A1 | A1: add r10, r2, r3 d0>A0 | B: csrw faultvec, r60 }
  B: csrr r20, faultvec
  B: csrr r21, faultperm
  B: csrr r22, bucket0
  B: csrr r23, flogstat
  B: csrr r24, faultcount0_0
  L0: st.d r20, p7, 0 | L1: st.d r22, p7, 8
  B: csrw flogsel, r0
  B: csrr r25, flogword2
  L0: st.d r24, p7, 16
  B: csrw faultvec, r0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; WRITE IN THE NEXT BUNDLE, REPLAYED
next_k:
{ A0: sub r12, r2, r3 o1>A1 | A1: sub r12, r2, r3 d1>A0 }
  B: csrw faultvec, r60
  B: csrr r20, faultvec
  B: csrr r21, faultperm
  B: csrr r22, bucket0
  B: csrr r23, flogstat
  B: csrr r24, faultcount0_0
  L0: st.d r20, p7, 32 | L1: st.d r22, p7, 40
  B: csrw flogsel, r62
  B: csrr r25, flogword2
  L0: st.d r24, p7, 48
  B: csrw faultvec, r0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; WRITE FOUR BUNDLES LATER, REPLAYED FROM E1
far_k:
{ A0: xor r13, r2, r4 o2>A1 | A1: xor r13, r2, r4 d2>A0 }
  L0: st.w r12, p7, 0x80
  L0: lnop
  L0: lnop
  B: csrw faultvec, r61
  B: csrr r20, faultvec
  B: csrr r21, faultperm
  B: csrr r22, bucket0
  B: csrr r23, flogstat
  B: csrr r24, faultcount0_0
  L0: st.d r20, p7, 64 | L1: st.d r22, p7, 72
  B: csrw flogsel, r63
  B: csrr r25, flogword2
  L0: st.d r24, p7, 80
  L0: st.w r10, p7, 0x84 | L1: st.w r13, p7, 0x88
  B: halt

.org TABLE
.word 0x12345678, 0x0badf00d
.word 0x5a5a0f0f, 0x00f1e2d3
.word 0x100, 0x1000
