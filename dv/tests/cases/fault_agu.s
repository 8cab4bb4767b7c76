.equ OUT, 0x20100
.equ DATA, 0x21000

; SETUP
; Only PSETI runs on the load-store slots before the first load, because a
; stuck address generator traps the first LD or ST of its slot.
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  L0: pseti p1, DATA | L1: pseti p2, OUT
  L0: pseti p3, DATA + 0x20 | L1: pseti m3, 8
  B: csrw tvec, r59
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; LOADS AND STORES ON BOTH SLOTS
load_l0:
  L0: ld.w r10, p1, 0x18
  B: bnop
load_l1:
  L1: ld.d r12, p1, 0x08
  B: bnop
store_l1:
  L1: st.w r10, p2+=8
  B: bnop
store_l0:
  L0: st.d r12, p2, 0x10
  L0: ld.w r14, p3+=m3 | L1: ld.w r15, p3, 4
  L0: ld.w r16, p3+=m3
  L1: st.d r14, p2+=8
  L1: st.w r16, p2, 0x10
  L0: pget r18, p2 | L1: pget r19, p3
  L0: st.d r18, p2, 0x20
  B: halt

; TRAP HANDLER
; Keeps to the B slot, so a stuck address generator cannot trap it again.
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, mcause
  B: halt

.org DATA
.dword 0x0123456789abcdef, 0xfedcba9876543210
.dword 0x1111222233334444, 0x5555666677778888
.dword 0x99990000aaaa0000, 0xbbbb0000cccc0000
.dword 0x0f0f0f0f1e1e1e1e, 0x2d2d2d2d3c3c3c3c
