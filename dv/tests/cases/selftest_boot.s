; Boot self-test from the reset PC, then FAULTVEC stored beside its word.
.equ OUT, 0x3fff0

.org 0
  B: call r63, selftest
returned:
  B: csrr r1, faultvec | L0: pseti p1, OUT
  L0: st.w r1, p1, 0
  B: halt

.include "../../../sw/selftest.s"
