.equ OUT, 0x20100

; A LOOP OF 64 PASSES
; r11 runs through 1 to 15 and wraps, so r12 = r11 + 4 has bit 4 set in four
; passes of every sixteen. With bit 4 of the A0 ALU stuck at zero, the A0
; and A1 pair mismatches in those passes and agrees in the others.
  L0: pseti p7, OUT
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: loop0 pass_last, 64
pass:
{ A2: add r10, r10, 1 o0>A3 | A3: add r10, r10, 1 d0>A2 }
{ A2: and r11, r10, 15 o1>A3 | A3: and r11, r10, 15 d1>A2 }
compare:
{ A0: add r12, r11, 4 o2>A1 | A1: add r12, r11, 4 d2>A0 }
{ A2: xor r13, r13, r12 o3>A3 | A3: xor r13, r13, r12 d3>A2 }
pass_last:
  L0: st.w r12, p7+=4

; VOTE STATE
; Read only by B and load-store syllables, so no marked operator is involved.
  L0: st.w r13, p7, 0
  B: csrr r30, faultvec
  B: csrr r31, faultperm
  B: csrr r32, flogstat
  B: csrr r16, faultcount0_0
  B: csrr r17, faultcount1_0
  B: csrr r18, faultcount2_0
  B: csrr r19, faultcount3_0
  L0: st.d r30, p7, 8 | L1: st.w r32, p7, 16
  L0: st.d r16, p7, 24 | L1: st.d r18, p7, 32
  B: halt
