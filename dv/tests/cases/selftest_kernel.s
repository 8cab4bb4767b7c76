; Boot self-test, then a kernel body whose pairs cover every slot of every
; class, so that an operator the self-test marked is carried by its partner.
.equ OUT, 0x30000

.org 0
  B: call r63, selftest
returned:
  B: csrr r1, faultvec | L0: pseti p1, 0x3fff0
  L0: st.w r1, p1, 0 | L1: pseti p2, OUT

; SETUP
{ A0: lui r1, 0x1234 o0>A1 | A1: lui r1, 0x1234 d0>A0 | A2: lui r2, 0x7654 o1>A3 | A3: lui r2, 0x7654 d1>A2 }
{ A0: add r1, r1, 0x5678 o0>A1 | A1: add r1, r1, 0x5678 d0>A0 | A2: add r2, r2, 0x3210 o1>A3 | A3: add r2, r2, 0x3210 d1>A2 }
{ A0: accw a0, r0 zero o0>A1 | A1: accw a0, r0 zero d0>A0 | A2: accw a1, r0 zero o1>A3 | A3: accw a1, r0 zero d1>A2 }
{ A0: lui r3, 0x3fc0 o0>A1 | A1: lui r3, 0x3fc0 d0>A0 | A2: add r4, r0, 7 o1>A3 | A3: add r4, r0, 7 d1>A2 }
{ A0: lui r7, 0x3f80 o0>A1 | A1: lui r7, 0x3f80 d0>A0 | A2: lui r9, 0x4000 o1>A3 | A3: lui r9, 0x4000 d1>A2 }
{ A1: add r5, r0, 99 o0>A2 | A2: add r5, r0, 99 d0>A1 | A3: add r6, r0, 5 o1>A0 | A0: add r6, r0, 5 d1>A3 | B: loop0 kernel_end, 8 }

; BODY
{ A0: mac2s a0, r1, r2 o0>A1 | A1: mac2s a0, r1, r2 d0>A0 | A2: cmacr a1, r1, r2 o1>A3 | A3: cmacr a1, r1, r2 d1>A2 }
{ A0: add r4, r4, r1 o0>A3 | A3: add r4, r4, r1 d0>A0 | A1: xor r5, r5, r2 o1>A2 | A2: xor r5, r5, r2 d1>A1 }
{ A0: fmadd r7, r3, r7, r9 o0>A1 | A1: fmadd r7, r3, r7, r9 d0>A0 | A2: ror r8, r1, 5 o1>A3 | A3: ror r8, r1, 5 d1>A2 }
{ A1: mac2s a0, r2, r8 o0>A2 | A2: mac2s a0, r2, r8 d0>A1 | A3: mac a1, r1, r8 o1>A0 | A0: mac a1, r1, r8 d1>A3 }
{ A1: fmul r9, r3, r9 rtz o0>A2 | A2: fmul r9, r3, r9 rtz d0>A1 | A0: ror r6, r6, r8 o1>A3 | A3: ror r6, r6, r8 d1>A0 }
{ A2: fadd r10, r7, r9 o0>A0 | A0: fadd r10, r7, r9 d0>A2 | A1: sra r11, r2, r4 o1>A3 | A3: sra r11, r2, r4 d1>A1 }
{ A3: srl r12, r11, 3 o0>A1 | A1: srl r12, r11, 3 d0>A3 | A0: sub r2, r2, r12 o1>A2 | A2: sub r2, r2, r12 d1>A0 }
kernel_end:
{ A2: ror r1, r1, 7 o0>A3 | A3: ror r1, r1, 7 d0>A2 | A0: mul r13, r1, r2 o1>A1 | A1: mul r13, r1, r2 d1>A0 }

; RESULTS
{ A0: accr r14, a0 o0>A1 | A1: accr r14, a0 d0>A0 | A2: accr r15, a1 o1>A3 | A3: accr r15, a1 d1>A2 }
{ A0: accrh r16, a0 o0>A1 | A1: accrh r16, a0 d0>A0 | A2: accrh r17, a1 o1>A3 | A3: accrh r17, a1 d1>A2 }
  L0: st.w r1, p2, 0 | L1: st.w r2, p2, 4
  L0: st.w r4, p2, 8 | L1: st.w r5, p2, 12
  L0: st.w r6, p2, 16 | L1: st.w r7, p2, 20
  L0: st.w r9, p2, 24 | L1: st.w r10, p2, 28
  L0: st.w r12, p2, 32 | L1: st.w r13, p2, 36
  L0: st.w r14, p2, 40 | L1: st.w r15, p2, 44
  L0: st.w r16, p2, 48 | L1: st.w r17, p2, 52
  B: halt

.include "../../../sw/selftest.s"
