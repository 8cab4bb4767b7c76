.equ LOG, 0x20000
.equ OUT, 0x20100
.equ TABLE, 0x21000

; SETUP
; FAULTVEC marks the ALU of A1 and A3, the MAC of A2 and the shifter of A3.
  L0: pseti p0, TABLE | L1: pseti p6, LOG
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.d r58, p0, 16 | L1: pseti p7, OUT
  B: csrw tvec, r59
  B: csrw faultvec, r58

; SAME-BUNDLE ALU PAIRS, ONE MEMBER MARKED
same_dup_marked:
{ A0: add r10, r2, r3 o0>A1 | A1: add r10, r2, r3 d0>A0 }
{ A2: xor r11, r10, r4 o1>A0 | A0: xor r11, r10, r4 d1>A2 }
same_orig_marked:
{ A1: sub r12, r11, r5 o2>A2 | A2: sub r12, r11, r5 d2>A1 }
{ A0: add r13, r12, r12 o3>A2 | A2: add r13, r12, r12 d3>A0 }

; SPLIT ALU PAIRS, ONE MEMBER MARKED
split_orig_marked:
  A1: or r14, r13, r2 o4>A0
  A0: or r14, r13, r2 d4>A1
{ A2: and r15, r14, r3 o5>A0 | A0: and r15, r14, r3 d5>A2 }
split_dup_marked:
  A0: add r16, r15, r4 o6>A1
  A1: add r16, r15, r4 d6>A0
{ A0: sub r17, r16, r2 o7>A2 | A2: sub r17, r16, r2 d7>A0 }
  L0: st.d r10, p7, 0 | L1: st.d r12, p7, 8
  L0: st.d r14, p7, 16 | L1: st.d r16, p7, 24

; SHIFTER PAIRS WITH A3 MARKED
{ A0: sll r18, r17, 3 o8>A3 | A3: sll r18, r17, 3 d8>A0 }
  A3: sra r19, r18, 2 o9>A2
  A2: sra r19, r18, 2 d9>A3
{ A0: add r20, r19, r18 o10>A2 | A2: add r20, r19, r18 d10>A0 }
  L0: st.d r18, p7, 32 | L1: st.w r20, p7, 40

; ACCUMULATOR CHAIN WITH A2 MARKED
{ A0: accw a3, r2 zero o11>A2 | A2: accw a3, r2 zero d11>A0 }
  A2: mac a3, r3, r4 o12>A0
  A0: mac a3, r3, r4 d12>A2
  B: bnop
{ A0: mac a3, r4, r5 o13>A2 | A2: mac a3, r4, r5 d13>A0 }
  B: bnop
  A0: cmacr a3, r2, r5 o14>A2
  A2: cmacr a3, r2, r5 d14>A0
{ A0: accr r22, a3 o15>A1 | A1: accr r22, a3 d15>A0 | A2: accrh r23, a3 o1>A3 | A3: accrh r23, a3 d1>A2 }
{ A0: mac2s a3, r22, r4 o2>A2 | A2: mac2s a3, r22, r4 d2>A0 }
{ A1: extr r24, a3, 4 rnd=2 sat=1 o3>A2 | A2: extr r24, a3, 4 rnd=2 sat=1 d3>A1 }
  L0: st.d r22, p7, 48 | L1: st.w r24, p7, 56
  B: csrr r60, trfopen
  L0: st.w r60, p7, 60

; BOTH MEMBERS MARKED
both:
{ A1: add r25, r2, r3 o4>A3 | A3: add r25, r2, r3 d4>A1 }
  L0: st.w r25, p7, 64
  B: halt

; MACHINE-CHECK HANDLER
; Uses only the B and load-store slots, so a stuck operator cannot reach it.
handler:
  B: csrr r50, cause
  B: csrr r51, mcause
  B: csrr r52, epc
  B: csrr r53, tval
  L0: st.d r50, p6, 0 | L1: st.d r52, p6, 8
  B: csrr r54, trfopen
  L0: st.w r54, p6, 16
  B: halt

.org TABLE
.word 0x12345678, 0x8badf00d
.word 0x5a5a0f0f, 0x40f1e2d3
.word 0x00003410, handler
