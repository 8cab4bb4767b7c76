.equ OUT, 0x20000
.equ LOG, 0x20400
.equ TABLE, 0x21000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0+=16 | L1: ld.d r4, p0, 8
{ A0: add r59, r0, dispatch o15>A1 | A1: add r59, r0, dispatch d15>A0 | L0: pseti p6, LOG }
  B: csrw tvec, r59
{ A0: add r10, r5, r0 o0>A1 | A1: add r10, r5, r0 d0>A0 | A2: add r14, r4, r0 o1>A3 | A3: add r14, r4, r0 d1>A2 }

; HANDLER READS AND WRITES A REGISTER UNCHECKED AT DEPTH 0
{ A0: add r61, r0, handler_a o14>A1 | A1: add r61, r0, handler_a d14>A0 }
  A0: add r10, r2, r3 o0>A1
  B: trap 1
  A1: add r10, r2, r3 d0>A0
  L0: st.d r10, p7+=8

; DUPLICATE IN A HANDLER FOR AN ENTRY OF DEPTH 0
{ A0: add r61, r0, handler_b o14>A1 | A1: add r61, r0, handler_b d14>A0 }
  A0: add r12, r2, r3 o3>A1
  B: trap 2
  A1: add r12, r2, r3 d3>A0
  L0: st.w r12, p7+=8

; RTE WITH A PAIR OPEN AT ITS OWN DEPTH
{ A0: add r61, r0, handler_c o14>A1 | A1: add r61, r0, handler_c d14>A0 }
  B: trap 3
  L0: st.w r13, p7+=8

; TRFDROP OF THE INTERRUPTED DEPTH
{ A0: add r61, r0, handler_d o14>A1 | A1: add r61, r0, handler_d d14>A0 }
{ A0: add r60, r0, after_drop o13>A1 | A1: add r60, r0, after_drop d13>A0 }
  A0: add r14, r2, r3 o5>A1
  B: trap 4
  A1: add r14, r2, r3 d5>A0
after_drop:
{ A2: add r15, r14, r0 o6>A3 | A3: add r15, r14, r0 d6>A2 }
  L0: st.d r14, p7+=8

; END
  B: csrr r62, trfopen
  B: csrr r63, status
  L0: st.d r62, p7+=8
  B: halt

; HANDLERS
dispatch:
  B: jr r61

handler_a:
{ A2: add r11, r10, r4 o1>A3 | A3: add r11, r10, r4 d1>A2 }
{ A0: add r10, r5, r5 o2>A1 | A1: add r10, r5, r5 d2>A0 }
  B: csrr r52, status
  L0: st.d r10, p6+=8 | L1: st.w r52, p6, 8
  L0: ld.w r0, p6+=8
  B: rte

handler_b:
  B: csrr r54, epc
{ A0: add r61, r0, log_and_resume o14>A1 | A1: add r61, r0, log_and_resume d14>A0 }
{ A0: add r53, r0, handler_b_return o12>A1 | A1: add r53, r0, handler_b_return d12>A0 }
  A1: add r12, r2, r3 d3>A0
handler_b_return:
  B: csrw epc, r54
  B: rte

handler_c:
  B: csrr r54, epc
{ A0: add r61, r0, log_and_resume o14>A1 | A1: add r61, r0, log_and_resume d14>A0 }
{ A0: add r53, r0, handler_c_return o12>A1 | A1: add r53, r0, handler_c_return d12>A0 }
  A0: add r13, r2, r4 o4>A1
  B: rte
handler_c_return:
  A1: add r13, r2, r4 d4>A0
  B: csrw epc, r54
  B: rte

handler_d:
  B: trfdrop 0
  B: csrr r55, trfopen
  L0: st.w r55, p6+=8
{ A0: add r61, r0, log_and_continue o14>A1 | A1: add r61, r0, log_and_continue d14>A0 }
  B: rte

; nested entry: log CAUSE, TVAL and STATUS, then resume at r53
log_and_resume:
  B: csrr r50, cause
  B: csrr r51, tval
  B: csrr r52, status
  L0: st.d r50, p6+=8 | L1: st.w r52, p6, 8
  L0: ld.w r0, p6+=8 | B: csrw epc, r53
  B: rte

; entry from depth 0: log CAUSE and TVAL, then continue at r60
log_and_continue:
  B: csrr r50, cause
  B: csrr r51, tval
  L0: st.d r50, p6+=8 | B: csrw epc, r60
  B: rte

.org TABLE
.word 0x00001234, 0x00000011
.word 0x7fff8001, 0xa5a50f0f
