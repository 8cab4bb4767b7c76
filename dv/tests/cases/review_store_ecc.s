.equ LOG, 0x20000
.equ OUT, 0x20100
.equ DATA, 0x21000

; SETUP
  L0: pseti p0, DATA | L1: pseti p6, LOG
  L0: ld.w r59, p0, 0x40 | L1: ld.d r2, p0, 0x48
  L0: pseti p1, DATA | L1: pseti p7, OUT
  B: csrw tvec, r59

; The DMA writes one byte of the bad half while this loop runs.
  B: loop0 wait_end, 100
wait_end:
  B: bnop

; BYTE STORE OVER AN UNCORRECTABLE HALF
; The drain finds the double-bit error, writes nothing and raises the store
; machine check at a later bundle, which the handler resumes.
byte_store:
  L0: st.b r2, p1, 0x11
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; HALFWORD STORE OVER THE UNCORRECTABLE HIGH HALF OF ANOTHER DOUBLEWORD
half_store:
  L1: st.h r3, p1, 0x26
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; THE HALF STAYED BAD, SO A LOAD TAKES MACHINE CHECK 6
{ A0: add r60, r0, after_load o0>A1 | A1: add r60, r0, after_load d0>A0 }
  L0: ld.w r10, p1, 0x10
after_load:

; THE GOOD HALF OF THE SAME DOUBLEWORD TAKES A BYTE STORE
  L0: ld.w r11, p1, 0x14
  L0: st.b r2, p1, 0x15
  L0: ld.w r12, p1, 0x14

; A FULL STORE REPLACES THE BAD HALF
  L0: st.w r3, p1, 0x10
  L0: ld.w r13, p1, 0x10
  L0: ld.w r14, p1, 0x20
  L0: st.d r10, p7, 0 | L1: st.d r12, p7, 8
  L0: st.w r14, p7, 16
  B: halt

; TRAP HANDLER
; Logs CAUSE, EPC, TVAL and MCAUSE. A store machine check returns to the
; bundle it was taken at, any other trap resumes at the address in r60.
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  B: csrr r53, mcause
  L0: st.d r50, p6, 0 | L1: st.d r52, p6, 8
{ A0: cmpeq r54, r53, 8 o1>A1 | A1: cmpeq r54, r53, 8 d1>A0 | L0: ld.w r0, p6+=16 }
  B: br.nez r54, resume
  B: csrw epc, r60
resume:
  B: rte

.org DATA
.dword 0x0123456789abcdef, 0xfedcba9876543210
.dword 0x1111222233334444, 0x5555666677778888
.dword 0x99990000aaaa0000, 0xbbbb0000cccc0000
.org DATA + 0x40
.word handler, 0
.word 0x000000a5, 0x00005a5a
