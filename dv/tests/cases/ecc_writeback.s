.equ LOG, 0x20000
.equ DATA, 0x20800

; The settings of each variant flip bits in some of r10 to r18 and a3 to a6
; before the first bundle. Sections whose words are not flipped run clean.
; Each CSRR of ECCCOUNT is at least six bundles older than the next first read
; of a flipped word, because a younger correction may reach a CSRR still in
; flight.
{ A0: add r59, r0, handler o0>A1
  A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  L0: pseti p6, LOG | L1: pseti p7, DATA

; r10 READ BY EVERY KIND OF SLOT IN BACK-TO-BACK BUNDLES
{ A0: add r20, r10, 5 o0>A1
  A1: add r20, r10, 5 d0>A0
  A2: sub r21, r10, r10 o1>A3
  A3: sub r21, r10, r10 d1>A2 }
{ A0: or r22, r10, 3 o2>A1
  A1: or r22, r10, 3 d2>A0
  L0: st.w r10, p6+=4 }
{ A2: xor r23, r10, 9 o3>A3
  A3: xor r23, r10, 9 d3>A2
  L0: st.w r10, p6+=4
  B: csrw scratch, r10 }
  B: csrr r24, ecccount
{ A1: add r25, r10, r24 o0>A2
  A2: add r25, r10, r24 d0>A1 }
  B: csrr r26, ecccount
  L0: st.w r20, p6+=4
  L0: st.w r21, p6+=4
  L0: st.w r22, p6+=4
  L0: st.w r23, p6+=4
  L0: st.w r24, p6+=4
  L0: st.w r25, p6+=4
  L0: st.w r26, p6+=4

; a3 READ BY ACCR, ACCRH AND EXTR
{ A0: accr r27, a3 o0>A1
  A1: accr r27, a3 d0>A0
  A2: accrh r28, a3 o1>A3
  A3: accrh r28, a3 d1>A2 }
{ A0: extr r29, a3, 15 rnd=1 sat=2 o0>A1
  A1: extr r29, a3, 15 rnd=1 sat=2 d0>A0 }
  B: csrr r30, ecccount
  L0: st.w r27, p6+=4
  L0: st.w r28, p6+=4
  L0: st.w r29, p6+=4
  L0: st.w r30, p6+=4
  B: bnop
  B: bnop

; r11 AND r12 READ IN ONE BUNDLE, THEN AGAIN
{ A0: add r31, r11, r12 o0>A1
  A1: add r31, r11, r12 d0>A0 }
{ A2: sub r32, r12, r11 o1>A3
  A3: sub r32, r12, r11 d1>A2 }
  B: csrr r33, ecccount
  L0: st.w r31, p6+=4
  L0: st.w r32, p6+=4
  L0: st.w r33, p6+=4
  B: bnop
  B: bnop
  B: bnop

; FIRST READ BY THE B SLOT (r15), BY A STORE (r16), BY A MAC INTO a4
  B: csrw scratch, r15
{ A0: add r34, r15, 1 o0>A1
  A1: add r34, r15, 1 d0>A0 }
  L0: st.w r16, p6+=4
{ A2: add r35, r16, 1 o1>A3
  A3: add r35, r16, 1 d1>A2 }
{ A0: mac a4, r20, r22 o0>A1
  A1: mac a4, r20, r22 d0>A0 }
{ A2: accr r36, a4 o1>A3
  A3: accr r36, a4 d1>A2 }
  B: csrr r37, ecccount
  L0: st.w r34, p6+=4
  L0: st.w r35, p6+=4
  L0: st.w r36, p6+=4
  L0: st.w r37, p6+=4
  B: bnop
  B: bnop

; WRITES IN FLIGHT OVER r13, r14, r17 AND a6 WHEN THEY ARE READ
{ A0: add r13, r0, 0x55 o0>A1
  A1: add r13, r0, 0x55 d0>A0 }
{ A2: add r38, r13, 1 o1>A3
  A3: add r38, r13, 1 d1>A2 }
{ A0: add r17, r0, 0x66 o0>A1
  A1: add r17, r0, 0x66 d0>A0 }
  L0: ld.w r14, p7, 0
{ A2: add r39, r14, 1 o1>A3
  A3: add r39, r14, 1 d1>A2 }
{ A0: add r40, r17, 1 o0>A1
  A1: add r40, r17, 1 d0>A0 }
{ A2: accw a6, r13 zero o1>A3
  A3: accw a6, r13 zero d1>A2 }
{ A0: accr r41, a6 o0>A1
  A1: accr r41, a6 d0>A0 }
{ A2: add r42, r13, r17 o1>A3
  A3: add r42, r13, r17 d1>A2 }
  B: csrr r43, ecccount
  L0: st.w r38, p6+=4
  L0: st.w r39, p6+=4
  L0: st.w r40, p6+=4
  L0: st.w r41, p6+=4
  L0: st.w r42, p6+=4
  L0: st.w r43, p6+=4

; a5, THEN r18, UNCORRECTABLE IN SOME VARIANTS
{ A0: accr r44, a5 o0>A1
  A1: accr r44, a5 d0>A0 }
{ A2: add r45, r18, 3 o1>A3
  A3: add r45, r18, 3 d1>A2 }
  B: csrr r46, ecccount
  L0: st.w r44, p6+=4
  L0: st.w r45, p6+=4
  L0: st.w r46, p6+=4
  B: halt

; HANDLER
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, mcause
  B: csrr r54, ecccount
  L0: st.w r50, p6+=4
  L0: st.w r51, p6+=4
  L0: st.w r52, p6+=4
  L0: st.w r53, p6+=4
  L0: st.w r54, p6+=4
  B: halt

.org DATA
.word 0x1234abcd
