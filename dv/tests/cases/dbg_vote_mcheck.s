.equ LOG, 0x20000
.equ OUT, 0x20100
.equ TABLE, 0x21000

; A0 and A2 are stuck at different values and FAULTVEC marks the ALU of A3,
; so the vote of the A0/A1 pair runs on A2, finds no majority and ends in
; machine check 11.
  L0: pseti p0, TABLE | L1: pseti p6, LOG
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.w r59, p0, 16 | L1: pseti p7, OUT
  B: csrw tvec, r59
  L0: ld.w r58, p0, 20
  B: csrw faultvec, r58

; Bundles discarded behind a CSRW still compute in E1, so the pair stays
; clear of that window.
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
before_pair:
  B: bnop
pair:
{ A0: add r10, r2, r3 o0>A1 | A1: add r10, r2, r3 d0>A0 }
  L0: st.w r10, p7, 0
  B: halt

; MACHINE-CHECK HANDLER
; Uses only the B and load-store slots, so a stuck operator cannot reach it.
.align 32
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
.word handler, 0x1000
