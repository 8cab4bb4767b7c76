.equ ACK, 0x3fff8
.equ EXT, 0x80000000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; SETUP
; Source 6 at priority 3. Each pass raises it with a delay one cycle longer
; than the pass before, so it arrives before, during and after the stalls
; of an external load and an external store.
  L0: pseti p7, ACK | L1: pseti p1, EXT
  L0: pseti m7, 0x03000000 | L1: pseti m6, 0x40
  L0: pget r40, m7 | L1: pget r41, m6
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42
{ A0: add r20, r0, 0x106 o5>A1 | A1: add r20, r0, 0x106 d5>A0
  A2: add r21, r0, 0x10000 o6>A3 | A3: add r21, r0, 0x10000 d6>A2 }

  B: loop1 outer_last, 30
  L0: st.w r20, p7, 0
  L0: ld.w r5, p1+=4
{ A0: add r6, r5, 1 o2>A1 | A1: add r6, r5, 1 d2>A0 }
  L1: st.w r6, p1, 0x100
  B: loop0 wait_last, 40
wait_last:
  B: bnop
outer_last:
{ A0: add r20, r20, r21 o5>A1 | A1: add r20, r20, r21 d5>A0 }
  B: halt

; HANDLER
.align 32
handler:
  B: csrr r50, tval
  B: csrr r51, epc
{ A0: and r54, r50, 0xff o7>A1 | A1: and r54, r50, 0xff d7>A0 }
  L0: st.w r54, p7, 0
  B: rte

.org EXT
.word 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
.word 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32
