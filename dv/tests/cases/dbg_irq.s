.equ ACK, 0x3fff8
.equ OUT, 0x21000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; Source 2 (priority 5) is raised 64 cycles after each store to ACK, by
; which time the debugger has halted the core, so the request waits for
; the resume. The handler drops the line and returns.
  L0: pseti p7, ACK | L1: pseti p5, OUT
  L0: pseti m7, 0x500 | L1: pseti m6, 0x4
  L0: pget r40, m7 | L1: pget r41, m6
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
{ A0: lui r20, 0x40 o2>A1 | A1: lui r20, 0x40 d2>A0 }
{ A0: or r20, r20, 0x102 o3>A1 | A1: or r20, r20, 0x102 d3>A0 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42

; first request, then a spin loop
raise_step:
  L0: st.w r20, p7, 0
  B: loop0 spin_last, 100
{ A0: add r10, r10, 1 o4>A1 | A1: add r10, r10, 1 d4>A0 }
spin_last:
{ A2: xor r11, r11, r10 o5>A3 | A3: xor r11, r11, r10 d5>A2 }

; second request, taken by the first bundle after a resume
raise_resume:
  L0: st.w r20, p7, 0
  B: loop0 spin2_last, 100
{ A0: add r10, r10, 3 o6>A1 | A1: add r10, r10, 3 d6>A0 }
spin2_last:
{ A2: xor r11, r11, r10 o7>A3 | A3: xor r11, r11, r10 d7>A2 }
  L0: st.w r10, p5+=4 | L1: st.w r11, p5, 4
  L0: st.w r12, p5+=8
  B: halt

.align 32
handler:
  B: csrr r62, tval
{ A0: add r12, r12, r62 o8>A1 | A1: add r12, r12, r62 d8>A0 }
  L0: st.w r62, p7, 0
  B: rte
