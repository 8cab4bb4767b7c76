.equ OUT, 0x20000

; SETUP
{ A0: add r2, r0, 1000 o0>A2 | A2: add r2, r0, 1000 d0>A0 }
{ A0: add r3, r0, -77 o0>A2 | A2: add r3, r0, -77 d0>A0 }
{ A0: add r4, r0, 0x40 o0>A2 | A2: add r4, r0, 0x40 d0>A0 }
{ A0: add r5, r0, 3 o0>A2 | A2: add r5, r0, 3 d0>A0 }
  L0: pseti p7, OUT

; RETIRE THE MAC OF A1
  B: csrw faultvec, r4
  B: csrr r20, faultvec

; VOTE
; The members read different sources. The third (A2) runs the duplicate's
; syllable on the duplicate's operands and sides with A0, so A3's MAC is
; marked.
vote:
{ A3: mac a1, r2, r5 zero o1>A0 | A0: mac a1, r2, r3 zero d1>A3 }

; CLEAR RUN OF A3
{ A3: mac a2, r2, r3 zero o2>A0 | A0: mac a2, r2, r3 zero d2>A3 }
{ A3: mac a2, r2, r5 o2>A0 | A0: mac a2, r2, r5 d2>A3 }
{ A3: mac a2, r3, r5 o2>A0 | A0: mac a2, r3, r5 d2>A3 }
{ A3: mac a2, r2, r5 o2>A0 | A0: mac a2, r2, r5 d2>A3 }
{ A3: mac a2, r3, r5 o2>A0 | A0: mac a2, r3, r5 d2>A3 }
{ A3: mac a2, r2, r5 o2>A0 | A0: mac a2, r2, r5 d2>A3 }
{ A3: mac a2, r3, r5 o2>A0 | A0: mac a2, r3, r5 d2>A3 }
clear:
{ A3: mac a2, r2, r5 o2>A0 | A0: mac a2, r2, r5 d2>A3 }

; A3 JUST CLEARED, A1 RETIRED
; Only A1 is marked, so A3 writes a3 and no machine check is due. The CSRR
; in the same bundle reads the fault vector that the pair is decoded with.
pair:
{ A3: mac a3, r3, r5 zero o3>A1 | A1: mac a3, r3, r5 zero d3>A3 | B: csrr r21, faultvec }
  B: csrr r22, faultvec

; RESULTS
{ A0: accr r10, a1 o4>A2 | A2: accr r10, a1 d4>A0 }
{ A0: accr r11, a2 o4>A2 | A2: accr r11, a2 d4>A0 }
{ A0: accr r12, a3 o4>A2 | A2: accr r12, a3 d4>A0 }
  L0: st.d r10, p7, 0 | L1: st.w r12, p7, 8
  L0: st.d r20, p7, 16 | L1: st.w r22, p7, 24
  B: csrr r30, faultperm
  B: csrr r31, bucket3
  B: csrr r32, bucket1
  B: csrr r33, flogstat
  B: csrw flogsel, r0
  B: csrr r34, flogword1
  B: csrr r35, flogword2
  B: csrr r36, faultcount3_2
  L0: st.d r30, p7, 32 | L1: st.d r32, p7, 40
  L0: st.d r34, p7, 48 | L1: st.w r36, p7, 56
  B: halt
