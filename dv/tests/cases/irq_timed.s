.equ ACK, 0x3fff8
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; The testbench raises sources 1 to 3 at set cycles and at set commits of
; loop_top, some as one-cycle pulses, while a two-bundle loop runs with
; interrupts enabled. Source 1 has priority 2, source 2 priority 5 and
; source 3 priority 7, and the handler lets higher ones in.
  L0: pseti p7, ACK | L1: pseti p5, 0x21000
  L0: pseti m7, 0x7520 | L1: pseti m6, 0xe
  L0: pget r40, m7 | L1: pget r41, m6
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42
  B: loop0 loop_last, 300
loop_top:
{ A0: add r10, r10, 1 o2>A1 | A1: add r10, r10, 1 d2>A0 }
loop_last:
{ A2: xor r11, r11, r10 o3>A3 | A3: xor r11, r11, r10 d3>A2 }
  B: halt

.align 32
handler:
  L0: st.d r60, p5+=8
  L0: st.d r62, p5+=8
  B: csrr r60, epc
  B: csrr r61, estatus
  L0: st.d r60, p5+=8
  B: csrr r62, tval
  B: csrr r63, status
{ A0: or r61, r63, 2 o4>A1 | A1: or r61, r63, 2 d4>A0 }
  B: csrw status, r61
  B: loop1 nest_last, 8
nest_last:
  B: bnop
  B: csrw status, r63
  L0: st.w r62, p7, 0
  L0: ld.d r60, p5, -8 | L1: ld.w r0, p5+=-8
  B: csrw epc, r60
  B: csrw estatus, r61
  L0: ld.d r62, p5, -8 | L1: ld.w r0, p5+=-8
  L0: ld.d r60, p5, -8 | L1: ld.w r0, p5+=-8
  B: rte
