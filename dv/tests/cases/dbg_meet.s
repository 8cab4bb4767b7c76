.equ ACK, 0x3fff8
.equ OUT, 0x21000
.equ DEVICE, 0x80000000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; Sites where the debug scripts make a halt request, a breakpoint, a
; watchpoint, a step or an interrupt meet at one bundle. Each hold site is an
; external load, held on the bus, and a store behind it, so that a request
; written while the load waits meets the store's bundle. Each vote site is a
; pair of the stuck ALU of A0 and A1, voted on A2, with FAULTVEC cleared
; before it. The spin loop at the end is stepped. Source 2 has priority 5,
; and the handler counts interrupts in r44 and drops the line.

; SETUP
  L0: pseti p7, ACK | L1: pseti p6, OUT
  L0: pseti p5, DEVICE
  L0: pseti m7, 0x500 | L1: pseti m6, 0x4
  L0: pget r40, m7 | L1: pget r41, m6
  L0: pseti m5, 3 | L1: pseti m4, 2
  L0: pget r42, m5 | L1: pget r43, m4
{ A2: add r59, r0, handler o0>A3 | A3: add r59, r0, handler d0>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42
  B: csrw leakperiod, r0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; HOLD SITES
before1:
  B: bnop
ext1:
  L0: ld.w r31, p5, 0
site1:
  L0: st.w r31, p6, 0x10
  B: bnop
  B: bnop
  B: bnop
  B: bnop
before2:
  B: bnop
ext2:
  L0: ld.w r32, p5, 0
site2:
  L0: st.w r32, p6, 0x20
  B: bnop
  B: bnop
  B: bnop
  B: bnop
before3:
  B: bnop
ext3:
  L0: ld.w r33, p5, 0
site3:
  L0: st.w r33, p6, 0x30
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; VOTE SITES
  B: csrw faultvec, r0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
before_vote1:
  B: bnop
vote1:
{ A0: add r11, r11, 0x11 o1>A1 | A1: add r11, r11, 0x11 d1>A0 }
after_vote1:
{ A2: add r21, r11, 1 o5>A3 | A3: add r21, r11, 1 d5>A2 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: csrw faultvec, r0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
before_vote2:
  B: bnop
vote2:
{ A0: add r12, r12, 0x11 o2>A1 | A1: add r12, r12, 0x11 d2>A0 | L0: st.w r12, p6, 0x40 }
after_vote2:
{ A2: add r22, r12, 1 o6>A3 | A3: add r22, r12, 1 d6>A2 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: csrw faultvec, r0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
before_vote3:
  B: bnop
vote3:
{ A0: add r13, r13, 0x11 o3>A1 | A1: add r13, r13, 0x11 d3>A0 }
after_vote3:
{ A2: add r23, r13, 1 o7>A3 | A3: add r23, r13, 1 d7>A2 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: csrw faultvec, r0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
before_vote4:
  B: bnop
vote4:
{ A0: add r14, r14, 0x11 o4>A1 | A1: add r14, r14, 0x11 d4>A0 }
after_vote4:
{ A2: add r24, r14, 1 o8>A3 | A3: add r24, r14, 1 d8>A2 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

  B: csrw faultvec, r0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
before_vote5:
  B: bnop
vote5:
{ A0: add r15, r15, 0x11 o12>A1 | A1: add r15, r15, 0x11 d12>A0 }
after_vote5:
  L0: st.w r15, p6, 0x50
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; SPIN
spin:
  B: loop0 spin_last, 3000
{ A2: add r46, r46, 1 o9>A3 | A3: add r46, r46, 1 d9>A2 }
spin_last:
{ A2: xor r47, r47, r46 o10>A3 | A3: xor r47, r47, r46 d10>A2 }
  L0: st.w r44, p6, 0x80 | L1: st.w r47, p6, 0x84
  B: halt

; HANDLER
.align 32
handler:
  B: csrr r50, cause
  B: csrr r51, epc
{ A2: add r44, r44, 1 o11>A3 | A3: add r44, r44, 1 d11>A2 }
  L0: st.w r43, p7, 0
  B: rte

.org DEVICE
.word 0x0dec0de5, 0x5eed1e55
