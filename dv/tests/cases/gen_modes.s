.equ ACK, 0x3fff8
.equ OUT, 0x20000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; The AGU of L2 is stuck, so the L2 store of each pass mismatches and is
; voted (third on the AGU of L1). Writing FAULTVEC back to zero clears the
; mark, so every pass votes again. Source 2 is raised one cycle later in
; each pass, and the debug scripts write their request one cycle later in
; each pass, so over the passes a request arrives in every cycle of the
; vote. The setup and the handler keep off L2. The leak is off, so that
; bucket reads do not depend on when the halts fall.
  L0: pseti p7, ACK | L1: pseti p6, OUT | L2: pseti p5, OUT + 0x200
  L0: pseti m7, 0x500 | L1: pseti m6, 0x4
  L0: pget r40, m7 | L1: pget r41, m6
{ A2: add r59, r0, handler o0>A3 | A3: add r59, r0, handler d0>A2 }
{ A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42
  B: csrw leakperiod, r0
{ A2: add r20, r0, 0x102 o2>A3 | A3: add r20, r0, 0x102 d2>A2 }
{ A2: add r21, r0, 0x10000 o3>A3 | A3: add r21, r0, 0x10000 d3>A2 }

  B: loop1 outer_last, 30
pass:
  B: csrw faultvec, r0
  L1: st.w r20, p7, 0
{ A0: add r10, r10, 0x11 o4>A1 | A1: add r10, r10, 0x11 d4>A0 }
voted:
  L0: st.w r10, p6+=4 | L2: st.w r10, p5+=4
{ A2: add r11, r10, 1 o5>A3 | A3: add r11, r10, 1 d5>A2 }
{ A2: xor r12, r12, r11 o6>A3 | A3: xor r12, r12, r11 d6>A2 }
  L1: st.w r12, p6, 0x100 | L2: ld.w r13, p5, -4
  B: loop0 wait_last, 30
wait_last:
  B: bnop
outer_last:
{ A2: add r20, r20, r21 o7>A3 | A3: add r20, r20, r21 d7>A2 }
  B: csrr r30, faultvec
  B: csrr r31, flogstat
  B: csrr r32, 0x0a4
  B: halt

; HANDLER
; A machine check ends the program, because voting must prevent it.
.align 32
handler:
  B: csrr r50, tval
  B: csrr r51, cause
  B: csrr r52, epc
{ A2: sub r53, r51, 6 o8>A3 | A3: sub r53, r51, 6 d8>A2 }
  B: br.eqz r53, stop
{ A2: and r54, r50, 0xff o9>A1 | A1: and r54, r50, 0xff d9>A2 }
  L1: st.w r54, p7, 0
  B: rte
stop:
  B: halt
