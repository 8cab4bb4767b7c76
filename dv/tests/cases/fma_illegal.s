.equ LOG, 0x20000
.equ DATA, 0x21000

; SETUP
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  L0: pseti p6, LOG | L1: pseti p1, DATA
  L0: ld.d r2, p1, 0 | L1: ld.w r4, p1, 8

; ILLEGAL: ROUNDING MODES 4 TO 6, NEXT TO AN ALU PAIR THAT MUST NOT COMMIT
{ A0: add r60, r0, after_rm4 o0>A1 | A1: add r60, r0, after_rm4 d0>A0 }
{ A0: fadd r10, r2, r3 rm=4 o0>A1 | A1: fadd r10, r2, r3 rm=4 d0>A0 | A2: add r11, r0, 4 o1>A3 | A3: add r11, r0, 4 d1>A2 }
after_rm4:
{ A0: add r60, r0, after_rm5 o0>A1 | A1: add r60, r0, after_rm5 d0>A0 }
{ A1: fmadd r10, r2, r3, r2 rm=5 o0>A2 | A2: fmadd r10, r2, r3, r2 rm=5 d0>A1 }
after_rm5:
{ A0: add r60, r0, after_rm6 o0>A1 | A1: add r60, r0, after_rm6 d0>A0 }
  A2: fmul r10, r2, r3 rm=6 o9>A0
after_rm6:

; ILLEGAL: AN IMMEDIATE
{ A0: add r60, r0, after_imm o0>A1 | A1: add r60, r0, after_imm d0>A0 }
{ A0: fadd r10, r2, 0x1000 o0>A2 | A2: fadd r10, r2, 0x1000 d0>A0 }
after_imm:

; ILLEGAL: FMA ON A3, AS A DUPLICATE AND AS A SPLIT ORIGINAL
{ A0: add r60, r0, after_a3 o0>A1 | A1: add r60, r0, after_a3 d0>A0 }
{ A2: fmul r10, r2, r3 o0>A3 | A3: fmul r10, r2, r3 d0>A2 }
after_a3:
{ A0: add r60, r0, after_a3_split o0>A1 | A1: add r60, r0, after_a3_split d0>A0 }
  A3: fsub r10, r2, r3 o10>A1
after_a3_split:

; ILLEGAL: OPCODE 0x1F
{ A0: add r60, r0, after_1f o0>A1 | A1: add r60, r0, after_1f d0>A0 }
  .syl 0x07ca08180001
  .syl 0x97ca08180040
after_1f:

; SCHEDULE: REFFU NAMES A3 FOR AN FMA
{ A0: add r60, r0, after_ref_orig o0>A1 | A1: add r60, r0, after_ref_orig d0>A0 }
  A0: fmadd r12, r2, r3, r2 o7>A3
after_ref_orig:
{ A0: add r60, r0, after_ref_dup o0>A1 | A1: add r60, r0, after_ref_dup d0>A0 }
  A1: fadd r12, r2, r3 o8>A2
  A2: fadd r12, r2, r3 d8>A3
after_ref_dup:
  A2: fadd r12, r2, r3 d8>A1

; MISALIGNED LOAD BESIDE AN FMA PAIR THAT WOULD RAISE OVERFLOW: NO FLAGS
{ A0: add r60, r0, after_misaligned o0>A1 | A1: add r60, r0, after_misaligned d0>A0 }
  B: csrw flags, r0
{ A0: fmul r15, r4, r4 o0>A2 | A2: fmul r15, r4, r4 d0>A0 | L0: ld.w r16, p1, 2 }
after_misaligned:
  B: csrr r17, flags
  L0: st.w r17, p6+=8

; LEGAL AFTER ALL: BITS 5:3 OF CTL, A SPLIT PAIR ACROSS A TRAP
{ A0: add r60, r0, after_late o0>A1 | A1: add r60, r0, after_late d0>A0 }
{ A2: fmsub r13, r2, r3, r2 ctl=0x3b o11>A0 | A0: fmsub r13, r2, r3, r2 ctl=0x3b d11>A2 }
  A0: fmul r14, r2, r3 rup o12>A1
  B: trap 0x12
after_late:
  A1: fmul r14, r2, r3 rup d12>A0

; RESULTS
  B: csrr r20, flags
  B: csrr r21, trfopen
  L0: st.d r10, p6+=16 | L1: st.d r12, p6, 8
  L0: st.d r20, p6+=16
  B: halt

; HANDLER
; Logs CAUSE, EPC, TVAL and STATUS, and resumes at r60.
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, status
  L0: st.d r50, p6+=16 | L1: st.d r52, p6, 8
  B: csrw epc, r60
  B: rte

.org DATA
.word 0x3fc00001, 0xc0100003
.word 0x7f000000
