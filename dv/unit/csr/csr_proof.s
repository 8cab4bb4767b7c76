; INTERRUPT LEVEL
; TVEC holds 8 bits in the proof build, so the handler lies below 0x100.
status_write:
  B: csrw status, r1
spin:
  B: br spin

estatus_write:
  B: csrw estatus, r1
estatus_return:
  B: rte

handler:
  B: halt

; VOTECFG, then a same-bundle ALU pair that disagrees, voted on A2
votecfg_write:
  L0: pseti p0, 0x20000
  B: csrw votecfg, r1
vote_a1:
{ A1: add r2, r0, 3 o0>A0
  A0: add r2, r0, 5 d0>A1 }
  B: halt

; agreeing pairs, each a compare for the clear run of a marked A1
agree_a1:
{ A1: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A1 }
{ A1: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A1 }
{ A1: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A1 }
{ A1: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A1 }
{ A1: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A1 }
{ A1: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A1 }
{ A1: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A1 }
  B: halt
agree_a1_last:
{ A1: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A1 }
  B: halt

leak_write:
  B: csrw leakperiod, r0
  B: halt

; A2 outvoted by A0 and the third on A1
vote_a2:
{ A2: add r2, r0, 3 o0>A0
  A0: add r2, r0, 5 d0>A2 }
  B: halt

faultvec_write:
  B: csrw faultvec, r1
  B: halt

agree_a2:
{ A2: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A2 }
{ A2: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A2 }
{ A2: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A2 }
{ A2: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A2 }
{ A2: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A2 }
{ A2: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A2 }
{ A2: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A2 }
{ A2: add r3, r0, 1 o1>A0
  A0: add r3, r0, 1 d1>A2 }
  B: halt
