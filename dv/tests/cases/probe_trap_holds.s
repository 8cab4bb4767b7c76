.equ OUT, 0x20000
.equ LOG, 0x20400
.equ TABLE, 0x21000
.equ EXT, 0x80000000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: pseti p1, EXT | L1: pseti p6, LOG
  L0: pseti p2, TABLE+0x40 | L1: pseti p3, TABLE+0x80
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59

; MISALIGNED AT C, BANK AT E1, GAP 0
  L0: ld.w r40, p0, 2 | B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 1 o3>A1 | A1: add r46, r45, 1 d3>A0 }
  L0: st.w r46, p7+=4

; MISALIGNED AT C, BANK AT E1, GAP 1
  L0: ld.w r40, p0, 2 | B: bnop
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 2 o3>A1 | A1: add r46, r45, 2 d3>A0 }
  L0: st.w r46, p7+=4

; MISALIGNED AT C, BANK AT E1, GAP 2
  L0: ld.w r40, p0, 2 | B: bnop
  B: bnop
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 3 o3>A1 | A1: add r46, r45, 3 d3>A0 }
  L0: st.w r46, p7+=4

; MISALIGNED AT C, BANK AT E1, GAP 3
  L0: ld.w r40, p0, 2 | B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 4 o3>A1 | A1: add r46, r45, 4 d3>A0 }
  L0: st.w r46, p7+=4

; MISALIGNED AT C, BANK AT E1, GAP 4
  L0: ld.w r40, p0, 2 | B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 5 o3>A1 | A1: add r46, r45, 5 d3>A0 }
  L0: st.w r46, p7+=4

; MISALIGNED AT C, EXTWAIT AT E1, GAP 0
  L0: ld.w r40, p0, 2 | B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 6 o1>A1 | A1: add r44, r43, 6 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 6 o3>A1 | A1: add r46, r45, 6 d3>A0 }
  L0: st.w r46, p7+=4

; MISALIGNED AT C, EXTWAIT AT E1, GAP 1
  L0: ld.w r40, p0, 2 | B: bnop
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 7 o1>A1 | A1: add r44, r43, 7 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 7 o3>A1 | A1: add r46, r45, 7 d3>A0 }
  L0: st.w r46, p7+=4

; MISALIGNED AT C, EXTWAIT AT E1, GAP 2
  L0: ld.w r40, p0, 2 | B: bnop
  B: bnop
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 8 o1>A1 | A1: add r44, r43, 8 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 8 o3>A1 | A1: add r46, r45, 8 d3>A0 }
  L0: st.w r46, p7+=4

; MISALIGNED AT C, EXTWAIT AT E1, GAP 3
  L0: ld.w r40, p0, 2 | B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 9 o1>A1 | A1: add r44, r43, 9 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 9 o3>A1 | A1: add r46, r45, 9 d3>A0 }
  L0: st.w r46, p7+=4

; MISALIGNED AT C, EXTWAIT AT E1, GAP 4
  L0: ld.w r40, p0, 2 | B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 10 o1>A1 | A1: add r44, r43, 10 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 10 o3>A1 | A1: add r46, r45, 10 d3>A0 }
  L0: st.w r46, p7+=4

; TRAP AT C, BANK AT E1, GAP 0
  L1: lnop | B: trap 9
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 11 o3>A1 | A1: add r46, r45, 11 d3>A0 }
  L0: st.w r46, p7+=4

; TRAP AT C, BANK AT E1, GAP 1
  L1: lnop | B: trap 9
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 12 o3>A1 | A1: add r46, r45, 12 d3>A0 }
  L0: st.w r46, p7+=4

; TRAP AT C, BANK AT E1, GAP 2
  L1: lnop | B: trap 9
  B: bnop
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 13 o3>A1 | A1: add r46, r45, 13 d3>A0 }
  L0: st.w r46, p7+=4

; TRAP AT C, BANK AT E1, GAP 3
  L1: lnop | B: trap 9
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 14 o3>A1 | A1: add r46, r45, 14 d3>A0 }
  L0: st.w r46, p7+=4

; TRAP AT C, BANK AT E1, GAP 4
  L1: lnop | B: trap 9
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 15 o3>A1 | A1: add r46, r45, 15 d3>A0 }
  L0: st.w r46, p7+=4

; TRAP AT C, EXTWAIT AT E1, GAP 0
  L1: lnop | B: trap 9
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 16 o1>A1 | A1: add r44, r43, 16 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 16 o3>A1 | A1: add r46, r45, 16 d3>A0 }
  L0: st.w r46, p7+=4

; TRAP AT C, EXTWAIT AT E1, GAP 1
  L1: lnop | B: trap 9
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 17 o1>A1 | A1: add r44, r43, 17 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 17 o3>A1 | A1: add r46, r45, 17 d3>A0 }
  L0: st.w r46, p7+=4

; TRAP AT C, EXTWAIT AT E1, GAP 2
  L1: lnop | B: trap 9
  B: bnop
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 18 o1>A1 | A1: add r44, r43, 18 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 18 o3>A1 | A1: add r46, r45, 18 d3>A0 }
  L0: st.w r46, p7+=4

; TRAP AT C, EXTWAIT AT E1, GAP 3
  L1: lnop | B: trap 9
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 19 o1>A1 | A1: add r44, r43, 19 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 19 o3>A1 | A1: add r46, r45, 19 d3>A0 }
  L0: st.w r46, p7+=4

; TRAP AT C, EXTWAIT AT E1, GAP 4
  L1: lnop | B: trap 9
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 20 o1>A1 | A1: add r44, r43, 20 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 20 o3>A1 | A1: add r46, r45, 20 d3>A0 }
  L0: st.w r46, p7+=4

; ACCESS AT C, BANK AT E1, GAP 0
  L0: ld.w r40, p1, 0 | L1: st.w r2, p1, 8
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 21 o3>A1 | A1: add r46, r45, 21 d3>A0 }
  L0: st.w r46, p7+=4

; ACCESS AT C, BANK AT E1, GAP 1
  L0: ld.w r40, p1, 0 | L1: st.w r2, p1, 8
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 22 o3>A1 | A1: add r46, r45, 22 d3>A0 }
  L0: st.w r46, p7+=4

; ACCESS AT C, BANK AT E1, GAP 2
  L0: ld.w r40, p1, 0 | L1: st.w r2, p1, 8
  B: bnop
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 23 o3>A1 | A1: add r46, r45, 23 d3>A0 }
  L0: st.w r46, p7+=4

; ACCESS AT C, BANK AT E1, GAP 3
  L0: ld.w r40, p1, 0 | L1: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 24 o3>A1 | A1: add r46, r45, 24 d3>A0 }
  L0: st.w r46, p7+=4

; ACCESS AT C, BANK AT E1, GAP 4
  L0: ld.w r40, p1, 0 | L1: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r41, p2, 0 | L1: ld.w r42, p3, 0
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 25 o3>A1 | A1: add r46, r45, 25 d3>A0 }
  L0: st.w r46, p7+=4

; ACCESS AT C, EXTWAIT AT E1, GAP 0
  L0: ld.w r40, p1, 0 | L1: st.w r2, p1, 8
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 26 o1>A1 | A1: add r44, r43, 26 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 26 o3>A1 | A1: add r46, r45, 26 d3>A0 }
  L0: st.w r46, p7+=4

; ACCESS AT C, EXTWAIT AT E1, GAP 1
  L0: ld.w r40, p1, 0 | L1: st.w r2, p1, 8
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 27 o1>A1 | A1: add r44, r43, 27 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 27 o3>A1 | A1: add r46, r45, 27 d3>A0 }
  L0: st.w r46, p7+=4

; ACCESS AT C, EXTWAIT AT E1, GAP 2
  L0: ld.w r40, p1, 0 | L1: st.w r2, p1, 8
  B: bnop
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 28 o1>A1 | A1: add r44, r43, 28 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 28 o3>A1 | A1: add r46, r45, 28 d3>A0 }
  L0: st.w r46, p7+=4

; ACCESS AT C, EXTWAIT AT E1, GAP 3
  L0: ld.w r40, p1, 0 | L1: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 29 o1>A1 | A1: add r44, r43, 29 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 29 o3>A1 | A1: add r46, r45, 29 d3>A0 }
  L0: st.w r46, p7+=4

; ACCESS AT C, EXTWAIT AT E1, GAP 4
  L0: ld.w r40, p1, 0 | L1: st.w r2, p1, 8
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r43, p1, 0
{ A0: add r44, r43, 30 o1>A1 | A1: add r44, r43, 30 d1>A0 }
{ A2: mul32 r45, r2, r3 o2>A3 | A3: mul32 r45, r2, r3 d2>A2 }
{ A0: add r46, r45, 30 o3>A1 | A1: add r46, r45, 30 d3>A0 }
  L0: st.w r46, p7+=4

  B: halt

; HANDLER: LOG, THEN SKIP THE TWO-SYLLABLE BUNDLE (TRAP RETURNS PAST ITSELF)
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  L0: st.w r50, p6+=4 | L1: st.w r51, p6, 4
  L0: ld.w r0, p6+=4
{ A0: sub r53, r50, 7 o5>A1 | A1: sub r53, r50, 7 d5>A0 | A2: add r54, r51, 12 o6>A3 | A3: add r54, r51, 12 d6>A2 }
  B: br.eqz r53, trap_return
  B: csrw epc, r54
trap_return:
  B: rte

.org TABLE
.word 0x12345678, 0x8000ffff, 0x00017fff, 0xfffe0003
.org TABLE+0x40
.word 0xabcdef01
.org TABLE+0x80
.word 0x10203040
.org EXT
.word 0xcafef00d, 0
