.equ LOG, 0x20000
.equ OUT, 0x20100
.equ TABLE, 0x21000

; SETUP
; FAULTVEC marks the FMA of A1 (r58), later also the FMA of A2 (r57).
; r2 1.5, r3 -0.3, r4 7.0, r5 1e-40 (subnormal)
  L0: pseti p0, TABLE | L1: pseti p6, LOG
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.d r56, p0, 16 | L1: pseti p7, OUT
  L0: ld.w r59, p0, 24
  B: csrw tvec, r59
  B: csrw faultvec, r57

; SAME-BUNDLE PAIRS, ONE MEMBER MARKED, EACH READ IN THE NEXT BUNDLE
{ A0: fmadd r10, r2, r3, r4 o0>A1 | A1: fmadd r10, r2, r3, r4 d0>A0 }
{ A1: fmul r11, r10, r5 rtz o1>A2 | A2: fmul r11, r10, r5 rtz d1>A1 }
{ A2: fsub r12, r11, r10 o2>A0 | A0: fsub r12, r11, r10 d2>A2 }
{ A1: fnmadd r13, r12, r3, r11 rup o3>A0 | A0: fnmadd r13, r12, r3, r11 rup d3>A1 }

; SPLIT PAIRS, ORIGINAL MARKED AND DUPLICATE MARKED
; The consumers of the marked duplicate sit at distance 1 to 5.
  A1: fadd r14, r13, r4 o4>A2
  A2: fadd r14, r13, r4 d4>A1
{ A0: fmul r15, r14, r14 o5>A2 | A2: fmul r15, r14, r14 d5>A0 }
  A2: fmsub r16, r15, r2, r14 o6>A1
  A1: fmsub r16, r15, r2, r14 d6>A2
{ A0: fadd r17, r16, r2 o7>A2 | A2: fadd r17, r16, r2 d7>A0 }
  A0: fnmsub r18, r16, r3, r4 o8>A1
  A1: fnmsub r18, r16, r3, r4 d8>A0
  B: bnop
{ A2: fmul r19, r18, r2 o9>A0 | A0: fmul r19, r18, r2 d9>A2 }
  A2: fmul r20, r17, r5 o10>A1
  A1: fmul r20, r17, r5 d10>A2
  B: bnop
  B: bnop
{ A0: fadd r21, r20, r20 o11>A2 | A2: fadd r21, r20, r20 d11>A0 }
  A0: fsub r22, r21, r19 o12>A1
  A1: fsub r22, r21, r19 d12>A0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A2: fmadd r23, r22, r22, r22 o13>A0 | A0: fmadd r23, r22, r22, r22 d13>A2 }
  L0: st.d r10, p7+=16 | L1: st.d r12, p7, 8
  L0: st.d r14, p7+=16 | L1: st.d r16, p7, 8
  L0: st.d r18, p7+=16 | L1: st.d r20, p7, 8
  L0: st.d r22, p7+=16 | B: csrr r24, flags
  L0: st.w r24, p7, 0

; BOTH MEMBERS MARKED: MACHINE CHECK 2
  B: csrw faultvec, r56
both:
{ A1: fadd r25, r2, r2 o14>A2 | A2: fadd r25, r2, r2 d14>A1 }
  B: halt

; MACHINE-CHECK HANDLER
; Uses only the B and load-store slots, so a stuck operator cannot reach it.
handler:
  B: csrr r50, cause
  B: csrr r51, mcause
  B: csrr r52, epc
  B: csrr r53, tval
  L0: st.d r50, p6, 0 | L1: st.d r52, p6, 8
  B: halt

.org TABLE
.word 0x3fc00000, 0xbe99999a
.word 0x40e00000, 0x000116c2
.word 0x880, 0x80
.word handler
