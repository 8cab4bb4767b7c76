.equ LOG, 0x20000
.equ DATA, 0x21000

{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  L0: pseti p6, LOG | L1: pseti p1, DATA

; CORRECTED LOADS OF BOTH HALVES, THEN A STORE THAT REWRITES THE WORD
  L0: ld.d r2, p1, 0 | L1: ld.w r4, p1, 12
  L0: ld.w r5, p1, 8
  L0: st.h r5, p1, 8
  L0: ld.d r6, p1, 8
  L0: lnop
  L0: lnop
  L0: st.d r2, p6+=16 | L1: st.d r4, p6, 8
  L0: st.d r6, p6+=8

; UNCORRECTABLE HALF: A FULL STORE OVER IT CLEARS IT, A LOAD OF THE OTHER
; HALF IS NOT CHECKED, A LOAD OF IT TAKES THE MACHINE CHECK
  L0: st.w r2, p1, 16
  L0: ld.w r8, p1, 16
  L0: ld.w r9, p1, 28
  L0: lnop
  L0: lnop
  L0: st.d r8, p6+=8
  L0: ld.w r10, p1, 24
  L0: st.w r10, p6, 0
  B: halt

; HANDLER
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, mcause
  L0: st.d r50, p6+=16 | L1: st.d r52, p6, 8
  B: halt

.org DATA
  .dword 0x0123456789abcdef, 0xfedcba9876543210
  .dword 0x1111222233334444, 0x5555666677778888
