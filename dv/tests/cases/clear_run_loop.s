.equ OUT, 0x20000

; SETUP
{ A1: add r2, r0, 1000 o0>A2 | A2: add r2, r0, 1000 d0>A1 }
{ A1: add r3, r0, -77 o0>A2 | A2: add r3, r0, -77 d0>A1 }
{ A1: add r4, r0, 0x1000 o0>A2 | A2: add r4, r0, 0x1000 d0>A1 }
  L0: pseti p7, OUT

; RETIRE THE ALU OF A3
  B: csrw faultvec, r4
  B: csrr r20, faultvec

; VOTE
; The members differ in their immediates. The third (A2) runs the
; duplicate's syllable and sides with A0, so A1's ALU is marked.
vote:
{ A1: add r10, r2, 1 o1>A0 | A0: add r10, r2, 2 d1>A1 }

; CLEAR RUN OF A1 IN A HARDWARE LOOP
; The compare that clears the mark is in the last bundle of the body, in the
; last pass, so the pair behind it follows the loop exit.
{ A0: add r11, r2, 0 o2>A2 | A2: add r11, r2, 0 d2>A0 }
  B: loop0 clear, 8
{ A0: xor r13, r11, r3 o4>A2 | A2: xor r13, r11, r3 d4>A0 }
clear:
{ A1: add r11, r11, r3 o2>A0 | A0: add r11, r11, r3 d2>A1 }

; A1 JUST CLEARED, A3 RETIRED
; Only A3 is marked, so A1 writes and no machine check is due. The CSRR in
; the same bundle reads the fault vector that the pair is decoded with.
pair:
{ A1: sub r12, r2, r3 o3>A3 | A3: sub r12, r2, r3 d3>A1 | B: csrr r21, faultvec }
  B: csrr r22, faultvec

; RESULTS
  L0: st.d r10, p7, 0 | L1: st.w r12, p7, 8
  L0: st.d r20, p7, 16 | L1: st.w r22, p7, 24
  B: csrr r30, faultperm
  B: csrr r31, bucket1
  B: csrr r32, bucket3
  B: csrr r33, flogstat
  B: csrw flogsel, r0
  B: csrr r34, flogword1
  B: csrr r35, flogword2
  B: csrr r36, faultcount1_0
  L0: st.d r30, p7, 32 | L1: st.d r32, p7, 40
  L0: st.d r34, p7, 48 | L1: st.w r36, p7, 56
  B: halt
