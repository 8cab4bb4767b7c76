.equ FIRST, 0x21040
.equ SECOND, 0x22000
.equ THIRD, 0x23220

; SETUP
; The three addresses differ in bits 4, 5, 6 and 9, so a bit held in one
; generator can be wrong for one access only.
  L0: pseti p0, FIRST | L1: pseti p1, SECOND | L2: pseti p2, THIRD
  L0: pseti m6, handler
  L0: pget r59, m6
  B: csrw tvec, r59
  B: bnop
  B: bnop

; THREE LOADS IN ONE BUNDLE
voted:
  L0: ld.w r10, p0, 0 | L1: ld.w r11, p1, 0 | L2: ld.w r12, p2, 0
  L0: st.w r10, p1, 8 | L1: st.w r11, p2, 8 | L2: st.w r12, p0, 8
  B: csrr r20, faultvec
  B: csrr r21, flogstat
  B: halt

; HANDLER
.align 32
handler:
  B: csrr r50, cause
  B: csrr r51, mcause
  B: csrr r52, epc
  B: csrr r53, faultvec
  B: csrr r54, flogstat
  B: csrw flogsel, r0
  B: csrr r55, flogword2
  B: csrr r56, flogword3
  B: csrr r57, flogword4
  B: csrr r58, flogword5
  B: halt

.org FIRST
.word 0x1234abcd
.org SECOND
.word 0x0badf00d
.org THIRD
.word 0x5a5a0f0f
