.equ IRQEN0, 0x070
.equ IRQEN1, 0x071

; Lines 10, 40 and 63 toggle at random in every cycle, so requests appear
; and are withdrawn all the time. Every decision at C is checked against
; the lines the core sampled. The handler does not clear anything, so the
; main loop only advances in cycles without a request.
  L0: pseti m7, 0x00000300 | L1: pseti m6, 0x10000000
  L0: pseti m5, 0x00000600 | L1: pseti m4, 0x80000100
  L0: pget r40, m7 | L1: pget r41, m6
  L0: pget r42, m5 | L1: pget r43, m4
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r44, r0, 3 o1>A3 | A3: add r44, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw 0x073, r40
  B: csrw 0x079, r41
  B: csrw 0x077, r42
  B: csrw IRQEN0, r40
  B: csrw IRQEN1, r43
  B: csrw status, r44
{ A2: add r10, r10, 1 o2>A3 | B: loop0 loop_last, 30 }
loop_top:
{ A3: add r10, r10, 1 d2>A2 | A0: add r12, r12, 7 o3>A1 }
{ A1: add r12, r12, 7 d3>A0 | A0: add r13, r13, 5 o4>A3 }
loop_last:
{ A3: add r13, r13, 5 d4>A0 | A2: add r10, r10, 1 o2>A3 }
{ A3: add r10, r10, 1 d2>A2 }
  B: halt

.align 32
handler:
  B: csrr r50, tval
  B: csrr r51, epc
  B: csrr r52, 0x07a
  B: rte
