.equ LOG, 0x20000
.equ GOOD, 0x80000000
.equ BAD, 0x80001000

{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  L0: pseti p6, LOG | L1: pseti p3, GOOD
  L0: pseti p4, BAD
{ A0: add r10, r0, 0x77 o0>A1 | A1: add r10, r0, 0x77 d0>A0 }

; LOAD WITH AN ERROR RESPONSE, A PAIR IN THE SAME BUNDLE MUST NOT COMMIT
{ A0: add r60, r0, after_load o0>A1 | A1: add r60, r0, after_load d0>A0 }
{ A0: add r11, r0, 5 o0>A1 | A1: add r11, r0, 5 d0>A0 | L0: ld.w r12, p4, 8 }
after_load:

; STORE WITH AN ERROR RESPONSE, POINTER UPDATE MUST NOT COMMIT
{ A0: add r60, r0, after_store o0>A1 | A1: add r60, r0, after_store d0>A0 }
  L1: st.d r10, p4+=16
after_store:
  L0: pget r13, p4

; GOOD ACCESSES STILL WORK AFTERWARDS
  L0: st.w r10, p3, 0
  L0: ld.w r14, p3, 0
  L0: lnop
  L0: lnop
  L0: lnop

; BYTE LOAD AT THE LAST ERROR BYTE
{ A0: add r60, r0, after_byte o0>A1 | A1: add r60, r0, after_byte d0>A0 }
  L0: ld.b r15, p4, 0xfff
after_byte:
  L0: st.d r10, p6+=16 | L1: st.d r12, p6, 8
  L0: st.d r14, p6+=16
  B: halt

; HANDLER
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, status
  L0: st.d r50, p6+=16 | L1: st.d r52, p6, 8
  B: csrw epc, r60
  B: rte
