.equ LOG, 0x20000
.equ FLAG, 0x21100
.equ TABLE, 0x21000

; SETUP
; FAULTVEC marks the ALU of A3. FLAG is zero in the image and one after the
; machine-check handler, so the run after the soft reset skips to the end.
  L0: pseti p0, TABLE | L1: pseti p6, LOG
  L0: ld.d r2, p0, 0 | L1: ld.w r59, p0, 8
  L0: ld.w r58, p0, 12 | L1: pseti p7, FLAG
  L0: ld.w r60, p7, 0
  B: csrw tvec, r59
  B: csrw faultvec, r58
  B: br.nez r60, second_run

; Bundles discarded behind a CSRW still compute in E1, so the pairs stay
; clear of that window.
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; VOTE, THEN MACHINE CHECK 2
; A0 is stuck, so the A0/A1 pair is voted on A2 and A0 is marked. The A0/A3
; pair then has both members marked.
vote:
{ A0: add r10, r2, r3 o0>A1 | A1: add r10, r2, r3 d0>A0 }
  L0: st.w r10, p6, 0
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
both_marked:
{ A0: add r11, r2, r3 o1>A3 | A3: add r11, r2, r3 d1>A0 }
  L0: st.w r11, p6, 4
  B: halt

second_run:
  L0: ld.w r61, p6, 0
  B: halt

; MACHINE-CHECK HANDLER
; Only B and load-store syllables, so the stuck ALU cannot reach it. It
; sets FLAG and waits for the debugger.
handler:
  B: csrr r50, cause
  B: csrr r51, mcause
  L0: st.d r50, p6, 8
  L0: pseti p5, 1
  L0: pget r44, p5
  L0: st.w r44, p7, 0
spin:
  B: br.eqz r0, spin

.org TABLE
.word 0x12345678, 0x0badf00d
.word handler, 0x1000

.org FLAG
.word 0, 0
