.equ LOG, 0x20000
.equ DATA, 0x21000
.equ EXTERNAL, 0x80000000

; SETUP
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  L0: pseti p6, LOG | L1: pseti p1, DATA
  L0: pseti p2, 0x100 | L1: pseti p3, EXTERNAL

; ILLEGAL: ALL-ZERO SYLLABLE
{ A0: add r60, r0, after_zero o0>A1 | A1: add r60, r0, after_zero d0>A0 }
  .syl 0x800000000000
after_zero:

; ILLEGAL: L0 AND L2 WRITE ONE POINTER, THEN L1 AND L2
{ A0: add r60, r0, after_clash_l0 o0>A1 | A1: add r60, r0, after_clash_l0 d0>A0 }
  L0: ld.w r18, p1+=4 | L2: pseti p1, DATA + 8
after_clash_l0:
{ A0: add r60, r0, after_clash_l1 o0>A1 | A1: add r60, r0, after_clash_l1 d0>A0 }
  L1: ld.w r18, p1+=4 | L2: st.w r10, p1+=8
after_clash_l1:

; ILLEGAL: TWO SYLLABLES ON L0, THE FIRST A PAIR THAT MUST NOT COMMIT
{ A0: add r60, r0, after_twice o0>A1 | A1: add r60, r0, after_twice d0>A0 }
  .syl 0x418000000000
  .syl 0xc18000000000
after_twice:

; ILLEGAL: A PAIR AND A BAD B-SLOT OPCODE IN ONE BUNDLE
{ A0: add r60, r0, after_bop o0>A1 | A1: add r60, r0, after_bop d0>A0 }
  .syl 0x005202000289
  .syl 0x1052020002c8
  .syl 0xefc000000000
after_bop:

; MISALIGNED LOAD AND STORE, WITH AN ALU PAIR IN THE SAME BUNDLE
{ A0: add r60, r0, after_misaligned o0>A1 | A1: add r60, r0, after_misaligned d0>A0 }
{ A0: add r10, r0, 99 o0>A1 | A1: add r10, r0, 99 d0>A0 | L0: ld.w r11, p1, 2 }
after_misaligned:
{ A0: add r60, r0, after_misaligned_st o0>A1 | A1: add r60, r0, after_misaligned_st d0>A0 }
  L0: st.w r10, p1, 8 | L1: st.d r10, p1, 4
after_misaligned_st:

; ACCESS FAULT: LOAD FROM THE ITCM, TWO AND THREE EXTERNAL ACCESSES IN ONE BUNDLE
{ A0: add r60, r0, after_itcm o0>A1 | A1: add r60, r0, after_itcm d0>A0 }
  L0: ld.w r12, p2, 0 | L1: pseti p4, 0x1234
after_itcm:
{ A0: add r60, r0, after_two_ext o0>A1 | A1: add r60, r0, after_two_ext d0>A0 }
  L0: ld.w r13, p3, 0 | L1: st.w r10, p3, 8
after_two_ext:
{ A0: add r60, r0, after_three_ext o0>A1 | A1: add r60, r0, after_three_ext d0>A0 }
  L0: ld.w r13, p3, 0 | L1: st.w r10, p3, 8 | L2: ld.w r19, p3, 16
after_three_ext:
{ A0: add r60, r0, after_two_ext_l2 o0>A1 | A1: add r60, r0, after_two_ext_l2 d0>A0 }
  L0: ld.w r13, p1, 0 | L1: st.w r10, p3, 8 | L2: ld.w r19, p3, 16
after_two_ext_l2:

; TRAP, RETURNS TO THE FALL-THROUGH
{ A0: add r60, r0, after_trap o0>A1 | A1: add r60, r0, after_trap d0>A0 }
{ A2: add r14, r0, 7 o1>A3 | A3: add r14, r0, 7 d1>A2 | B: trap 0x1234 }
after_trap:

; FETCH ACCESS: JUMP PAST THE ITCM
{ A0: add r60, r0, after_fetch o0>A1 | A1: add r60, r0, after_fetch d0>A0 }
{ A0: add r15, r0, 0x10000 o0>A1 | A1: add r15, r0, 0x10000 d0>A0 }
  B: jr r15
after_fetch:

; SCHEDULE VIOLATION: CONSUMER BEFORE THE DUPLICATE
{ A0: add r60, r0, after_schedule o0>A1 | A1: add r60, r0, after_schedule d0>A0 }
  A0: add r16, r10, 1 o3>A1
{ A2: add r17, r16, 1 o1>A3 | A3: add r17, r16, 1 d1>A2 }
after_schedule:
  A1: add r16, r10, 1 d3>A0

; RESULTS
  B: csrr r20, status
  B: csrr r21, trfopen
  L0: st.d r10, p6+=16 | L1: st.d r14, p6, 8
  L0: st.d r16, p6+=16 | L1: st.d r20, p6, 8
  B: halt

; HANDLER
; Logs CAUSE, EPC and TVAL with the depth from STATUS, and resumes at r60.
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, status
  L0: st.d r50, p6+=16 | L1: st.d r52, p6, 8
  B: csrw epc, r60
  B: rte

.org DATA
  .dword 0x1111222233334444, 0x5555666677778888
