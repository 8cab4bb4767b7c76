.equ ACK, 0x3fff8
.equ OUT, 0x20000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; SETUP
; Source 3 at priority 4. Each outer pass raises it through the doorbell
; with a delay one cycle longer than the pass before, so that over the
; passes it arrives at every bundle of the inner body and at its loop end.
  L0: pseti p7, ACK | L1: pseti p6, OUT
  L0: pseti m7, 0x4000 | L1: pseti m6, 0x8
  L0: pget r40, m7 | L1: pget r41, m6
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42
{ A0: add r20, r0, 0x103 o5>A1 | A1: add r20, r0, 0x103 d5>A0
  A2: add r21, r0, 0x10000 o6>A3 | A3: add r21, r0, 0x10000 d6>A2 }

; A LOOP WITH A SPLIT PAIR OPEN AT EVERY BOUNDARY
; Each bundle closes the pair the one before opened and opens another, and
; the last bundle of the body opens the pair that the first one closes.
  B: loop1 outer_last, 24
  L0: st.w r20, p7, 0
{ A2: add r10, r10, 1 o2>A3 | B: loop0 loop_last, 8 }
loop_top:
{ A3: add r10, r10, 1 d2>A2 | A0: add r12, r12, 7 o3>A1 }
{ A1: add r12, r12, 7 d3>A0 | A0: add r13, r13, 5 o4>A3 }
loop_last:
{ A3: add r13, r13, 5 d4>A0 | A2: add r10, r10, 1 o2>A3 }
{ A3: add r10, r10, 1 d2>A2 }
  B: loop0 wait_last, 10
wait_last:
  B: bnop
outer_last:
{ A0: add r20, r20, r21 o5>A1 | A1: add r20, r20, r21 d5>A0 }
  L0: st.w r10, p6+=4 | L1: st.w r12, p6, 4
  L0: st.w r13, p6+=8
  B: csrr r14, lc0
  B: halt

; HANDLER
.align 32
handler:
  B: csrr r50, tval
  B: csrr r51, epc
  B: csrr r52, trfopen
  B: csrr r53, lc0
{ A0: and r54, r50, 0xff o7>A1 | A1: and r54, r50, 0xff d7>A0 }
  L0: st.w r54, p7, 0
  B: rte
