.equ LOG, 0x20000
.equ OUT, 0x20100
.equ TABLE, 0x21000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p6, LOG
  L0: pseti p1, EXT | L1: pseti p2, DTCM_ODD
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.w r59, p0, 16 | L1: pseti p7, OUT
  B: csrw tvec, r59

; CSRW discards the bundles behind it, and the slots still compute on the
; operands those bundles left in R. The padding keeps every flip target out
; of that window, because a flip is matched on a value.
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop


; EXTERNAL STORE IN A BUNDLE WHOSE PAIR MISMATCHES
{ A0: add r60, r0, case2 o15>A1 | A1: add r60, r0, case2 d15>A0 }
  B: bnop
  B: bnop
mismatch_store:
{ A0: add r10, r2, r3 o0>A1 | A1: add r10, r2, r3 d0>A0 | L0: st.w r4, p1, 0 }
  L0: st.w r10, p7, 0

; EXTERNAL LOAD IN A BUNDLE WHOSE PAIR MISMATCHES
case2:
{ A0: add r60, r0, case3 o15>A1 | A1: add r60, r0, case3 d15>A0 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
mismatch_load:
{ A2: sub r11, r4, r5 o1>A3 | A3: sub r11, r4, r5 d1>A2 | L1: ld.w r12, p1, 8 }
  L0: st.w r12, p7, 4

; TWO EXTERNAL ACCESSES IN ONE BUNDLE
case3:
{ A0: add r60, r0, case4 o15>A1 | A1: add r60, r0, case4 d15>A0 }
  L0: st.w r2, p1, 16 | L1: st.w r3, p1, 24
case4:
{ A0: add r60, r0, case5 o15>A1 | A1: add r60, r0, case5 d15>A0 }
  L0: ld.w r13, p1, 32 | L1: st.w r3, p1, 40
case5:
{ A0: add r60, r0, case6 o15>A1 | A1: add r60, r0, case6 d15>A0 }
  L0: ld.d r14, p1, 48 | L1: ld.w r16, p1, 56

; EXTERNAL STORE BESIDE A MISALIGNED ACCESS
case6:
{ A0: add r60, r0, case7 o15>A1 | A1: add r60, r0, case7 d15>A0 }
  L0: st.w r2, p1, 64 | L1: ld.w r17, p2, 0

; EXTERNAL STORE BESIDE A SCHEDULE VIOLATION
case7:
{ A0: add r60, r0, case8 o15>A1 | A1: add r60, r0, case8 d15>A0 }
  A2: add r18, r2, r4 o2>A3
{ A0: add r19, r18, r2 o3>A1 | A1: add r19, r18, r2 d3>A0 | L0: st.w r3, p1, 72 }
case8:
{ A0: add r60, r0, case9 o15>A1 | A1: add r60, r0, case9 d15>A0 }
  A3: add r18, r2, r4 d2>A2

; ONE EXTERNAL ACCESS PER BUNDLE GOES OUT
case9:
  L0: st.w r2, p1, 80 | L1: st.w r3, p7, 16
  L0: ld.w r20, p7, 16 | L1: ld.w r21, p1, 80
  L0: st.d r20, p7, 24
  B: halt

; TRAP HANDLER
; Logs CAUSE, EPC, TVAL and MCAUSE, then resumes at the address in r60.
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, mcause
  L0: st.d r50, p6, 0 | L1: st.d r52, p6, 8
  L0: ld.w r0, p6+=16
  B: csrw epc, r60
  B: rte

.equ EXT, 0x80000000
.equ DTCM_ODD, 0x20802

.org TABLE
.word 0x12345678, 0x0badf00d
.word 0x5a5a0f0f, 0x00f1e2d3
.word handler

.org EXT
.dword 0x1111111111111111, 0x2222222222222222, 0x3333333333333333
.dword 0x4444444444444444, 0x5555555555555555, 0x6666666666666666
.dword 0x7777777777777777, 0x8888888888888888, 0x9999999999999999
.dword 0xaaaaaaaaaaaaaaaa, 0xbbbbbbbbbbbbbbbb
