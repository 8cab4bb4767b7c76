.equ OUT, 0x20000
.equ AREA, 0x24000
.equ TAG, 0x1e100

; The ALU of A1 is stuck at AREA + 0x108 (see the settings), so the A0 and A1
; pair of voted mismatches in every pass and is voted on A2, which marks A1.
; FAULTVEC written back to zero clears the mark, so every pass votes again.
; The leak is off.
;
; Before the vote, later bundles take the duplicate's stuck r10 from the
; bypass, so the load of hold_load reads AREA + 0x108 and passes E1 at once.
; In the replay r10 holds AREA, so the load overlaps the store of hold_store
; and waits in E1 until that store reaches the store buffer. The bundles
; behind it wait in the replay buffer meanwhile, and hold_store goes on to
; C. From hold_store on, each bundle writes TAG plus its number on A2, which
; the testbench follows at E1 (+REPLAY_TAGS).
  L0: pseti p6, OUT | L1: pseti p4, AREA
{ A2: add r9, r0, 0x12000 o0>A3 | A3: add r9, r0, 0x12000 d0>A2 }
{ A2: add r9, r9, r9 o0>A3 | A3: add r9, r9, r9 d0>A2 }
  B: csrw leakperiod, r0

  B: loop0 pass_last, 16
pass:
  B: csrw faultvec, r0
{ A2: add r12, r12, 1 o0>A3 | A3: add r12, r12, 1 d0>A2 }
  B: bnop
  B: bnop
  B: bnop
voted:
{ A0: add r10, r9, r0 o1>A1 | A1: add r10, r9, r0 d1>A0 }
hold_store:
{ A2: add r41, r0, TAG+1 o2>A3 | A3: add r41, r0, TAG+1 d2>A2 | L0: pset p5, r10 | L1: st.w r12, p4, 0 }
hold_load:
{ A2: add r41, r0, TAG+2 o2>A3 | A3: add r41, r0, TAG+2 d2>A2 | L0: ld.w r20, p5, 0 }
{ A2: add r41, r0, TAG+3 o2>A3 | A3: add r41, r0, TAG+3 d2>A2 }
{ A2: add r41, r0, TAG+4 o2>A3 | A3: add r41, r0, TAG+4 d2>A2 }
{ A2: add r41, r0, TAG+5 o2>A3 | A3: add r41, r0, TAG+5 d2>A2 }
{ A2: add r41, r0, TAG+6 o2>A3 | A3: add r41, r0, TAG+6 d2>A2 }
{ A2: add r42, r20, r41 o3>A3 | A3: add r42, r20, r41 d3>A2 }
pass_last:
  L0: st.w r20, p6+=4 | L1: st.w r42, p6, 0x100

  L0: st.w r10, p6, 0x200
  B: halt
