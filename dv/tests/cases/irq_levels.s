.equ ACK, 0x3fff8
.equ IRQEN0, 0x070
.equ IRQEN1, 0x071
.equ IRQPRIO0, 0x072
.equ IRQPRIO1, 0x073
.equ IRQACT0, 0x07c

; SETUP
; Sources 0 to 7 have priority 0 to 7, sources 9 and 10 share priority 3 and
; source 8 has priority 7 but stays disabled.
  L0: pseti p7, ACK | L1: pseti m7, 0x76543210
  L0: pseti m6, 0x00000337 | L1: pseti m5, 0x000006ff
  L0: pget r40, m7 | L1: pget r41, m6
  L0: pget r42, m5
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQPRIO1, r41
  B: csrw IRQEN0, r42
{ A0: add r43, r0, 3 o1>A1 | A1: add r43, r0, 3 d1>A0 }
  B: csrw status, r43

; EVERY PRIORITY FROM 7 DOWN TO 1, EACH RAISED AT LEVEL 0
{ A0: add r1, r0, 0x107 o2>A1 | A1: add r1, r0, 0x107 d2>A0 }
each_level:
  L0: st.w r1, p7, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: sub r1, r1, 1 o3>A1 | A1: sub r1, r1, 1 d3>A0 }
{ A0: sub r2, r1, 0x100 o4>A1 | A1: sub r2, r1, 0x100 d4>A0 }
  B: br.nez r2, each_level

; PRIORITY 0 AND A DISABLED SOURCE NEVER INTERRUPT
{ A0: add r3, r0, 0x100 o5>A1 | A1: add r3, r0, 0x100 d5>A0
  A2: add r4, r0, 0x108 o6>A3 | A3: add r4, r0, 0x108 d6>A2 }
  L0: st.w r3, p7, 0 | L1: st.w r4, p7, 0
  B: loop0 quiet_end, 20
quiet_end:
  B: bnop
  B: csrr r5, 0x07a
  L0: st.w r0, p7, 0
{ A0: add r4, r0, 8 o7>A1 | A1: add r4, r0, 8 d7>A0 }
  L0: st.w r4, p7, 0

; AT LEVEL 4, PRIORITY 4 WAITS AND PRIORITY 5 IS TAKEN
{ A0: add r6, r0, 0x403 o8>A1 | A1: add r6, r0, 0x403 d8>A0
  A2: add r7, r0, 0x104 o9>A3 | A3: add r7, r0, 0x104 d9>A2 }
  B: csrw status, r6
  L0: st.w r7, p7, 0
  B: loop0 wait4_end, 20
wait4_end:
  B: bnop
{ A0: add r7, r0, 0x105 o10>A1 | A1: add r7, r0, 0x105 d10>A0 }
  L0: st.w r7, p7, 0
  B: loop0 wait5_end, 20
wait5_end:
  B: bnop
; Dropping the level to 0 with source 4 still high takes it at once.
  B: csrw status, r43
  B: bnop
  B: bnop
  B: bnop

; TWO SOURCES OF ONE PRIORITY RAISED TOGETHER: THE LOWER NUMBER FIRST
{ A0: add r8, r0, 0x10a o11>A1 | A1: add r8, r0, 0x10a d11>A0
  A2: add r9, r0, 0x109 o12>A3 | A3: add r9, r0, 0x109 d12>A2 }
  L0: st.w r8, p7, 0 | L1: st.w r9, p7, 0
  B: loop0 tie_end, 30
tie_end:
  B: bnop
  B: csrr r10, status

; A SOURCE DISABLED WHILE THE LEVEL HOLDS IT OFF IS NOT TAKEN ONCE THE LEVEL DROPS
{ A0: add r11, r0, 0x703 o13>A1 | A1: add r11, r0, 0x703 d13>A0
  A2: add r12, r0, 0x106 o14>A3 | A3: add r12, r0, 0x106 d14>A2 }
  B: csrw status, r11
  L0: st.w r12, p7, 0
  B: loop0 held_end, 10
held_end:
  B: bnop
{ A0: and r13, r42, 0xfbf o15>A1 | A1: and r13, r42, 0xfbf d15>A0 }
  B: csrw IRQEN0, r13
  B: csrw status, r43
  B: loop0 after_end, 20
after_end:
  B: bnop
{ A0: add r12, r0, 6 o0>A1 | A1: add r12, r0, 6 d0>A0 }
  L0: st.w r12, p7, 0

; FIELD WIDTHS: ALL ONES WRITTEN AND READ BACK WITH INTERRUPTS DISABLED
{ A0: add r14, r0, -1 o1>A1 | A1: add r14, r0, -1 d1>A0
  A2: add r18, r0, 1 o2>A3 | A3: add r18, r0, 1 d2>A2 }
  B: csrw status, r18
  B: csrw 0x079, r14
  B: csrw IRQEN1, r14
  B: csrr r15, 0x079
  B: csrr r16, IRQEN1
  B: csrr r17, IRQACT0
  B: halt

; HANDLER
; Reads what the entry left, clears its own source and returns.
.align 32
handler:
  B: csrr r50, tval
  B: csrr r51, status
  B: csrr r52, estatus
  B: csrr r53, IRQACT0
  B: csrr r54, epc
  L0: st.w r50, p7, 0
  B: rte
