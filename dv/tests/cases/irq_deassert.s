.equ ACK, 0x3fff8
.equ EXT, 0x80000000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; SETUP
; Source 5 at priority 5 and source 7 at priority 6.
  L0: pseti p7, ACK | L1: pseti p1, EXT
  L0: pseti m7, 0x60500000 | L1: pseti m6, 0xa0
  L0: pget r40, m7 | L1: pget r41, m6
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41

; A PULSE WHILE INTERRUPTS ARE DISABLED
; Source 5 is high for eight cycles and low again long before the enable,
; so it is never taken.
{ A0: add r10, r0, 0x105 o2>A1 | A1: add r10, r0, 0x105 d2>A0 | L0: pseti m5, 0x80005 }
  L0: pget r11, m5
  L0: st.w r10, p7, 0
  L0: st.w r11, p7, 0
  B: loop0 off_last, 20
off_last:
  B: bnop
  B: csrw status, r42
  B: loop0 on_last, 20
on_last:
  B: bnop

; ONE-CYCLE PULSES AROUND AN EXTERNAL LOAD
; Each pass raises source 7 one cycle later than the pass before and drops
; it one cycle after. It must be taken exactly when a bundle is at C in the
; cycle that sees the pulse, and never while the load holds C.
{ A0: add r20, r0, 0x107 o4>A1 | A1: add r20, r0, 0x107 d4>A0
  A2: add r22, r0, 0x10007 o5>A3 | A3: add r22, r0, 0x10007 d5>A2 }
{ A0: add r21, r0, 0x10000 o6>A1 | A1: add r21, r0, 0x10000 d6>A0 }
  B: loop1 outer_last, 24
  L0: st.w r20, p7, 0 | L1: st.w r22, p7, 0
  L0: ld.w r5, p1, 0
{ A0: add r6, r5, 1 o7>A1 | A1: add r6, r5, 1 d7>A0 }
  B: loop0 wait_last, 30
wait_last:
  B: bnop
outer_last:
{ A0: add r20, r20, r21 o8>A1 | A1: add r20, r20, r21 d8>A0
  A2: add r22, r22, r21 o9>A3 | A3: add r22, r22, r21 d9>A2 }
  B: halt

.align 32
handler:
  B: csrr r50, tval
  B: csrr r51, epc
{ A0: and r54, r50, 0xff o10>A1 | A1: and r54, r50, 0xff d10>A0 }
  L0: st.w r54, p7, 0
  B: rte

.org EXT
.word 0x1234
