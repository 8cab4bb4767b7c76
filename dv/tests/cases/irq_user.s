.equ ACK, 0x3fff8
.equ DENIED, 0x24000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072
.equ MPUCTL, 0x083

; User code runs with interrupts enabled under the MPU. Each pass raises
; source 3 one cycle later than the pass before, so the interrupt lands on
; every bundle of the pass, including a store that the MPU denies. The
; interrupt wins over that access fault, and the store faults once it runs
; again after RTE.
;
; Region 0 denies the granule at DENIED, region 1 lets both modes run and
; read ITCM 0 to 0x1fff, region 2 lets both modes read and write the DTCM.
  L0: pseti p7, ACK | L1: pseti p2, DENIED
  L0: pseti m0, DENIED | L1: pseti m1, 0x1fe0
  L0: pseti m2, 0x20000 | L1: pseti m3, 0x3ffe0
  L0: pget r40, m0 | L1: pget r41, m1
  L0: pget r42, m2 | L1: pget r43, m3
{ A0: add r44, r0, 0x80 o0>A1 | A1: add r44, r0, 0x80 d0>A0
  A2: add r45, r0, 0xd5 o1>A3 | A3: add r45, r0, 0xd5 d1>A2 }
{ A0: add r46, r0, 0xb3 o2>A1 | A1: add r46, r0, 0xb3 d2>A0
  A2: add r56, r0, 1 o3>A3 | A3: add r56, r0, 1 d3>A2 }
  B: csrw 0x080, r40
  B: csrw 0x081, r40
  B: csrw 0x082, r44
  B: csrw 0x085, r41
  B: csrw 0x086, r45
  B: csrw 0x088, r42
  B: csrw 0x089, r43
  B: csrw 0x08a, r46
  B: csrw MPUCTL, r56
  L0: pseti m7, 0x4000 | L1: pseti m6, 0x8
  L0: pget r47, m7 | L1: pget r48, m6
{ A0: add r59, r0, handler o4>A1 | A1: add r59, r0, handler d4>A0
  A2: add r57, r0, user o5>A3 | A3: add r57, r0, user d5>A2 }
{ A0: add r58, r0, 2 o6>A1 | A1: add r58, r0, 2 d6>A0 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r47
  B: csrw IRQEN0, r48
  B: csrw epc, r57
  B: csrw estatus, r58
  B: rte

user:
{ A0: add r20, r0, 0x103 o7>A1 | A1: add r20, r0, 0x103 d7>A0
  A2: add r21, r0, 0x10000 o8>A3 | A3: add r21, r0, 0x10000 d8>A2 }
  B: loop1 user_last, 24
  L0: st.w r20, p7, 0
  B: loop0 lead_last, 2
lead_last:
  B: bnop
{ A0: add r10, r10, 1 o9>A1 | A1: add r10, r10, 1 d9>A0 }
store_denied:
  L0: st.w r10, p2, 0
{ A2: add r11, r11, r10 o10>A3 | A3: add r11, r11, r10 d10>A2 }
  B: loop0 wait_last, 20
wait_last:
  B: bnop
user_last:
{ A0: add r20, r20, r21 o11>A1 | A1: add r20, r20, r21 d11>A0 }
  B: trap 5

; HANDLER
; An interrupt clears its source, an access fault skips the store, and
; TRAP ends the test.
.align 32
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, estatus
{ A0: sub r54, r50, 9 o12>A1 | A1: sub r54, r50, 9 d12>A0
  A2: sub r55, r50, 7 o13>A3 | A3: sub r55, r50, 7 d13>A2 }
  B: br.eqz r54, interrupt
  B: br.eqz r55, finish
{ A0: add r60, r51, 6 o14>A1 | A1: add r60, r51, 6 d14>A0 }
  B: csrw epc, r60
  B: rte
interrupt:
{ A0: and r61, r52, 0xff o15>A1 | A1: and r61, r52, 0xff d15>A0 }
  L0: st.w r61, p7, 0
  B: rte
finish:
  B: halt
