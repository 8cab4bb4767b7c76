.equ ACK, 0x3fff8
.equ DATA, 0x22000
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; Each pass raises source 3 one cycle later than the pass before, over a
; run of bundles that restart fetch or trap: SYNC, CSRW, TRAP, a
; misaligned load and an illegal syllable. An interrupt that reaches one of
; them at C wins, and the bundle runs again after RTE.
  L0: pseti p7, ACK | L1: pseti p2, DATA
  L0: pseti m7, 0x4000 | L1: pseti m6, 0x8
  L0: pget r40, m7 | L1: pget r41, m6
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42
{ A0: add r20, r0, 0x103 o2>A1 | A1: add r20, r0, 0x103 d2>A0
  A2: add r21, r0, 0x10000 o3>A3 | A3: add r21, r0, 0x10000 d3>A2 }

  B: loop1 outer_last, 64
  L0: st.w r20, p7, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
sync_at:
  B: sync
csrw_at:
  B: csrw scratch, r20
trap_at:
  B: trap 3
misaligned_at:
  L0: ld.w r5, p2, 2
illegal_at:
  .syl 0x800000000000
  B: loop0 wait_last, 20
wait_last:
  B: bnop
outer_last:
{ A0: add r20, r20, r21 o4>A1 | A1: add r20, r20, r21 d4>A0 }
  B: halt

; HANDLER
; An interrupt clears its source, TRAP returns after itself, and the
; misaligned load and the illegal syllable are skipped.
.align 32
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
{ A0: sub r53, r50, 9 o5>A1 | A1: sub r53, r50, 9 d5>A0
  A2: sub r54, r50, 7 o6>A3 | A3: sub r54, r50, 7 d6>A2 }
  B: br.eqz r53, interrupt
  B: br.eqz r54, back
{ A0: add r55, r51, 6 o7>A1 | A1: add r55, r51, 6 d7>A0 }
  B: csrw epc, r55
back:
  B: rte
interrupt:
{ A0: and r56, r52, 0xff o8>A1 | A1: and r56, r52, 0xff d8>A0 }
  L0: st.w r56, p7, 0
  B: rte
