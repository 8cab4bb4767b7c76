.equ OUT, 0x20000
.equ LOG, 0x20400
.equ EXT, 0x80000000
.equ BAD, 0x80001000

; SETUP
  L0: pseti p7, OUT | L1: pseti p6, LOG
  L0: pseti p1, EXT | L1: pseti p2, BAD
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 | A2: add r2, r0, 0x1234 o1>A3 | A3: add r2, r0, 0x1234 d1>A2 }
  B: csrw tvec, r59

; BUS ERROR ON A LOAD AND ON A STORE
  L0: ld.w r10, p2, 0 | B: bnop
  L0: st.w r2, p2, 8 | B: bnop
  L0: st.w r10, p7+=4

; EXTERNAL STORE IN A BUNDLE WITH A SCHEDULE VIOLATION
  A0: add r30, r2, 1 o2>A1
  L0: st.w r2, p1, 0x40 | A2: add r31, r30, r0 o3>A3
  A1: add r30, r2, 1 d2>A0

; EXTERNAL STORE IN A TRAP BUNDLE AND BEHIND A MISALIGNED LOAD
  L0: st.w r2, p1, 0x48 | B: trap 0x55
  L0: ld.w r11, p7, 2 | L1: st.w r2, p1, 0x50

; TWO EXTERNAL ACCESSES IN ONE BUNDLE
  L0: ld.w r12, p1, 0 | L1: st.w r2, p1, 0x58

; STORE THEN LOAD OF THE SAME EXTERNAL WORD, AND A DTCM STORE BEFORE IT
  L0: st.w r2, p7+=4
  L0: st.w r2, p1, 0x60
  L0: ld.w r13, p1, 0x60
  B: bnop
  B: bnop
  B: bnop
{ A0: add r14, r13, 1 o4>A1 | A1: add r14, r13, 1 d4>A0 }
  L0: st.w r14, p7+=4 | L1: st.w r13, p1, 0x68
  L0: ld.d r16, p1, 0x60
  B: bnop
  B: bnop
  B: bnop
  L0: st.d r16, p7, 4
  B: halt

; HANDLER: LOG, THEN SKIP THE TWO-SYLLABLE BUNDLE
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
  L0: st.w r50, p6+=4 | L1: st.w r51, p6, 4
  L0: st.w r52, p6+=8
{ A0: sub r53, r50, 7 o5>A1 | A1: sub r53, r50, 7 d5>A0 | A2: add r54, r51, 12 o6>A3 | A3: add r54, r51, 12 d6>A2 }
  B: br.eqz r53, trap_return
  B: csrw epc, r54
trap_return:
  B: rte

.org EXT
.dword 0x1111111122222222
