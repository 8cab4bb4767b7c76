.equ LOG, 0x20000
.equ DATA, 0x21000
.equ EXTERNAL, 0x80000000

; SETUP
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  L0: pseti p6, LOG | L1: pseti p1, DATA
  L0: pseti p2, 0x100 | L1: pseti p3, EXTERNAL | L2: pseti p4, EXTERNAL + 0x40

; ONE EXTERNAL ACCESS IN L2
  L2: st.w r59, p3, 8 | L0: ld.d r10, p1, 0
  L2: ld.w r11, p3, 8 | L1: st.d r10, p1, 8

; ACCESS FAULT: TWO OR THREE EXTERNAL ACCESSES, TVAL FROM THE LOWEST SLOT
{ A0: add r60, r0, after_l1l2 o0>A1 | A1: add r60, r0, after_l1l2 d0>A0 }
  L2: ld.w r12, p3, 0 | L1: st.w r10, p4, 4
after_l1l2:
{ A0: add r60, r0, after_l0l2 o0>A1 | A1: add r60, r0, after_l0l2 d0>A0 }
  L2: ld.w r12, p3, 0 | L0: st.w r10, p4, 8 | L1: ld.w r13, p1, 0
after_l0l2:
{ A0: add r60, r0, after_three o0>A1 | A1: add r60, r0, after_three d0>A0 }
  L2: st.w r10, p3, 0 | L1: ld.w r13, p4, 12 | L0: ld.w r14, p3, 16
after_three:

; ACCESS FAULT OF L2 ALONE: A LOAD FROM THE ITCM
{ A0: add r60, r0, after_itcm o0>A1 | A1: add r60, r0, after_itcm d0>A0 }
  L2: ld.w r15, p2, 0 | L0: ld.w r16, p1, 0
after_itcm:

; MISALIGNED IN L2 AND L1: TVAL OF L1
{ A0: add r60, r0, after_misaligned o0>A1 | A1: add r60, r0, after_misaligned d0>A0 }
  L2: ld.w r17, p1, 2 | L1: st.h r10, p1, 5
after_misaligned:

; ILLEGAL: TWO WRITES OF ONE POINTER REGISTER IN ANY TWO SLOTS
{ A0: add r60, r0, after_clash02 o0>A1 | A1: add r60, r0, after_clash02 d0>A0 }
  L0: ld.w r18, p1+=4 | L2: pseti p1, DATA + 0x80
after_clash02:
{ A0: add r60, r0, after_clash12 o0>A1 | A1: add r60, r0, after_clash12 d0>A0 }
  L1: pseti m1, 8 | L2: pset m1, r10 | L0: ld.w r19, p1, 0
after_clash12:
{ A0: add r60, r0, after_clash_post o0>A1 | A1: add r60, r0, after_clash_post d0>A0 }
  L2: ld.w r18, p5+=4 | L1: ld.w r19, p5+=m1 | L0: ld.w r20, p1, 0
after_clash_post:
  L0: pseti p5, DATA + 8 | L1: pseti m5, 4 | L2: pseti p7, DATA + 16

; ILLEGAL: TWO SYLLABLES ON L2
{ A0: add r60, r0, after_twice o0>A1 | A1: add r60, r0, after_twice d0>A0 }
  .syl 0x718000000000
  .syl 0xf18000000000
after_twice:

; RESULTS
  L0: ld.w r21, p5+=m5 | L1: ld.w r22, p1+=4 | L2: ld.w r23, p7+=-4
  L0: pget r24, p5 | L1: pget r25, p1 | L2: pget r26, p7
  L0: st.d r10, p6+=16 | L1: st.d r12, p6, 8
  L0: st.d r14, p6+=16 | L2: st.d r16, p6, 8
  L0: st.d r18, p6+=16 | L2: st.d r20, p6, 8
  L0: st.d r22, p6+=16 | L2: st.d r24, p6, 8
  L1: st.d r26, p6+=8
  B: halt

; HANDLER
; Logs CAUSE, EPC and TVAL with STATUS, and resumes at r60.
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, status
  L0: st.d r50, p6+=16 | L2: st.d r52, p6, 8
  B: csrw epc, r60
  B: rte

.org DATA
  .dword 0x1111222233334444, 0x5555666677778888, 0x99990000aaaabbbb
