.equ OUT, 0x20100
.equ DATA, 0x21000

; SETUP
; VOTECFG keeps its reset value and the leak is off. Address bit 6 is set
; only in the fifth pass.
  L0: pseti p1, DATA | L1: pseti p7, OUT | L2: pseti m5, handler
  L0: pget r10, p1 | L1: pget r11, p7 | L2: pget r63, m5
  B: csrw leakperiod, r0
  B: csrw tvec, r63
  B: csrr r20, faultvec
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; PASSES
; The AGU of L0 is outvoted in the first pass. Its eighth agreeing compare
; is the last bundle of the fourth pass, so the mark clears at a loop end
; and the first load of the fifth pass must be voted.
  B: loop0 pass_end, 5
pass:
  L0: ld.w r10, p1+=8
pass_end:
  L0: ld.w r11, p1+=8 | L1: st.d r10, p7+=8

  B: csrr r21, faultvec
  B: csrr r22, gencount0
  B: csrr r23, gencount3
  B: csrr r24, flogstat
  B: bnop
  L1: st.d r20, p7+=8
  L1: st.d r22, p7+=8
  B: halt

; HANDLER
.align 32
handler:
  B: csrr r60, cause
  B: csrr r61, mcause
  B: csrr r62, epc
  B: csrr r59, faultvec
  L1: st.d r60, p7, 0x100
  L1: st.d r62, p7, 0x108
  L1: st.w r59, p7, 0x110
  B: halt

.org DATA
  .dword 0x7d3a11c2e4f08b65, 0x19e62ba8c05d7f34, 0xa4c7305f9b21e6d8, 0x5e0b94d17a3c62f9
  .dword 0xc28f6e01d54a93b7, 0x3b91d7a46e08f52c, 0xe6504c3b29d1a87f, 0x82fa1d6b07c3e594
  .dword 0x4f1ec8930ab67d25, 0xd9a3527e81f40c6b
