.equ ACK, 0x3fff8
.equ OUT, 0x20000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; Source 2 at priority 5, interrupts enabled. The handler drops the line
; through the doorbell word and returns.
  L0: pseti p7, ACK | L1: pseti p6, OUT
  L0: pseti m7, 0x500 | L1: pseti m6, 0x4
  L0: pget r40, m7 | L1: pget r41, m6
{ A2: add r59, r0, handler o0>A3 | A3: add r59, r0, handler d0>A2 }
{ A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42

; The debug script writes DCTRL.HALT a fixed time after the first bundle of
; each pass, and source 2 rises one cycle later in each pass.
  B: loop0 pass_end, 24
pass:
{ A0: add r10, r10, 0x11 o2>A1 | A1: add r10, r10, 0x11 d2>A0 }
{ A2: add r11, r10, 1 o3>A3 | A3: add r11, r10, 1 d3>A2 }
{ A0: xor r12, r12, r11 o4>A1 | A1: xor r12, r12, r11 d4>A0 }
{ A2: add r13, r12, r10 o5>A3 | A3: add r13, r12, r10 d5>A2 }
{ A0: sub r14, r13, r11 o6>A1 | A1: sub r14, r13, r11 d6>A0 }
  L0: st.w r10, p6+=4 | L1: st.w r12, p6, 0x100
{ A2: or r15, r14, r10 o7>A3 | A3: or r15, r14, r10 d7>A2 }
{ A0: add r16, r15, r13 o8>A1 | A1: add r16, r15, r13 d8>A0 }
{ A2: xor r17, r16, r12 o9>A3 | A3: xor r17, r16, r12 d9>A2 }
{ A0: add r18, r17, r11 o10>A1 | A1: add r18, r17, r11 d10>A0 }
{ A2: sub r19, r18, r14 o11>A3 | A3: sub r19, r18, r14 d11>A2 }
{ A0: add r21, r19, r15 o12>A1 | A1: add r21, r19, r15 d12>A0 }
{ A2: xor r22, r21, r16 o13>A3 | A3: xor r22, r21, r16 d13>A2 }
{ A0: add r23, r22, r17 o14>A1 | A1: add r23, r22, r17 d14>A0 }
pass_end:
  L0: st.w r23, p6, 0x200 | L1: st.w r19, p6, 0x300

  L0: st.w r22, p6, 0 | L1: st.w r21, p6, 4
  B: halt

.align 32
handler:
  B: csrr r50, tval
{ A2: and r54, r50, 0xff o15>A3 | A3: and r54, r50, 0xff d15>A2 }
  L0: st.w r54, p7, 0
  B: rte
