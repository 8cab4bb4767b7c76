.equ OUT, 0x20000
.equ LOG, 0x20400
.equ TABLE, 0x21000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0+=16 | L1: ld.d r4, p0, 8
{ A0: add r59, r0, handler o15>A1 | A1: add r59, r0, handler d15>A0 | L0: pseti p6, LOG }
  B: csrw tvec, r59

; RULE 1, ARITHMETIC SOURCES AND DESTINATIONS
{ A0: add r60, r0, case1 o15>A1 | A1: add r60, r0, case1 d15>A0 }  ; src1
  A0: add r10, r2, r3 o0>A1
{ A2: add r11, r10, r2 o1>A3 | A3: add r11, r10, r2 d1>A2 }
case1:
{ A0: add r60, r0, case2 o15>A1 | A1: add r60, r0, case2 d15>A0 }  ; src2
  A0: add r10, r2, r3 o0>A1
{ A2: add r11, r2, r10 o1>A3 | A3: add r11, r2, r10 d1>A2 }
case2:
{ A0: add r60, r0, case3 o15>A1 | A1: add r60, r0, case3 d15>A0 }  ; src3 of SEL
  A0: add r10, r2, r3 o0>A1
{ A2: sel r11, r2, r3, r10 o1>A3 | A3: sel r11, r2, r3, r10 d1>A2 }
case3:
{ A0: add r60, r0, case4 o15>A1 | A1: add r60, r0, case4 d15>A0 }  ; destination
  A0: add r10, r2, r3 o0>A1
{ A2: add r10, r2, r2 o1>A3 | A3: add r10, r2, r2 d1>A2 }
case4:
{ A0: add r60, r0, case5 o15>A1 | A1: add r60, r0, case5 d15>A0 }  ; accumulator addend
  A0: accw a2, r2 zero o0>A1
{ A2: mac a2, r3, r4 o1>A3 | A3: mac a2, r3, r4 d1>A2 }
case5:
{ A0: add r60, r0, case6 o15>A1 | A1: add r60, r0, case6 d15>A0 }  ; accumulator read by ACCR
  A0: accw a2, r2 zero o0>A1
{ A2: accr r11, a2 o1>A3 | A3: accr r11, a2 d1>A2 }
case6:
{ A0: add r60, r0, case7 o15>A1 | A1: add r60, r0, case7 d15>A0 }  ; accumulator written under CtlZero
  A0: accw a2, r2 zero o0>A1
{ A2: mac a2, r3, r4 zero o1>A3 | A3: mac a2, r3, r4 zero d1>A2 }
case7:

; RULE 1, LOAD-STORE SLOTS
{ A0: add r60, r0, case8 o15>A1 | A1: add r60, r0, case8 d15>A0 }  ; store data
  A0: add r10, r2, r3 o0>A1
  L0: st.w r10, p7, 0
case8:
{ A0: add r60, r0, case9 o15>A1 | A1: add r60, r0, case9 d15>A0 }  ; high word of a doubleword store
  A0: add r11, r2, r3 o0>A1
  L0: st.d r10, p7, 0
case9:
{ A0: add r60, r0, case10 o15>A1 | A1: add r60, r0, case10 d15>A0 }  ; load destination
  A0: add r10, r2, r3 o0>A1
  L1: ld.w r10, p0, 0
case10:
{ A0: add r60, r0, case11 o15>A1 | A1: add r60, r0, case11 d15>A0 }  ; high word of a doubleword load
  A0: add r11, r2, r3 o0>A1
  L1: ld.d r10, p0, 0
case11:
{ A0: add r60, r0, case12 o15>A1 | A1: add r60, r0, case12 d15>A0 }  ; PSET source
  A0: add r10, r2, r3 o0>A1
  L0: pset m1, r10
case12:
{ A0: add r60, r0, case13 o15>A1 | A1: add r60, r0, case13 d15>A0 }  ; PGET destination
  A0: add r10, r2, r3 o0>A1
  L0: pget r10, p0
case13:

; RULE 1, BRANCH SLOT
{ A0: add r60, r0, case14 o15>A1 | A1: add r60, r0, case14 d15>A0 }  ; BR condition
  A0: add r10, r2, r3 o0>A1
  B: br.nez r10, case14
case14:
{ A0: add r60, r0, case15 o15>A1 | A1: add r60, r0, case15 d15>A0 }  ; JR target
  A0: add r10, r2, r3 o0>A1
  B: jr r10
case15:
{ A0: add r60, r0, case16 o15>A1 | A1: add r60, r0, case16 d15>A0 }  ; CALLR target
  A0: add r10, r2, r3 o0>A1
  B: callr r11, r10
case16:
{ A0: add r60, r0, case17 o15>A1 | A1: add r60, r0, case17 d15>A0 }  ; CALL link
  A0: add r10, r2, r3 o0>A1
  B: call r10, case17
case17:
{ A0: add r60, r0, case18 o15>A1 | A1: add r60, r0, case18 d15>A0 }  ; CSRW source
  A0: add r10, r2, r3 o0>A1
  B: csrw scratch, r10
case18:
{ A0: add r60, r0, case19 o15>A1 | A1: add r60, r0, case19 d15>A0 }  ; CSRR destination
  A0: add r10, r2, r3 o0>A1
  B: csrr r10, scratch
case19:
{ A0: add r60, r0, case20 o15>A1 | A1: add r60, r0, case20 d15>A0 }  ; LOOP count register
  A0: add r10, r2, r3 o0>A1
  B: loop1 case20, r10
case20:

; LOWEST SLOT DECIDES TVAL
{ A0: add r60, r0, case21 o15>A1 | A1: add r60, r0, case21 d15>A0 }  ; A3 before L0
{ A0: add r10, r2, r3 o0>A2 | A1: add r11, r2, r3 o1>A2 }
{ A3: add r12, r10, r2 o2>A2 | A2: add r12, r10, r2 d2>A3 | L0: st.w r11, p7, 0 }
case21:
{ A0: add r60, r0, case22 o15>A1 | A1: add r60, r0, case22 d15>A0 }  ; A1 before A2
{ A0: add r10, r2, r3 o0>A3 | A1: add r11, r2, r3 o1>A3 }
{ A1: add r12, r11, r2 o2>A0 | A0: add r12, r11, r2 d2>A1 | A2: add r13, r10, r2 o3>A3 | A3: add r13, r10, r2 d3>A2 }
case22:

; RULE 2, LIVE ENTRY
{ A0: add r60, r0, case23 o15>A1 | A1: add r60, r0, case23 d15>A0 }  ; entry opened earlier
  A0: add r10, r2, r3 o0>A1
  A2: add r12, r2, r3 o0>A3
case23:
{ A0: add r60, r0, case24 o15>A1 | A1: add r60, r0, case24 d15>A0 }  ; two originals of one bundle on one entry
{ A0: add r12, r2, r3 o3>A1 | A2: sub r13, r2, r3 o3>A3 }
case24:
{ A0: add r60, r0, case25 o15>A1 | A1: add r60, r0, case25 d15>A0 }  ; original on an entry unchecked at depth 0 through its destination
  A0: add r10, r2, r3 o4>A1
  A2: add r10, r2, r4 o5>A3
case25:

; LEGAL: ENTRY AND DESTINATION CLOSED AND REOPENED IN ONE BUNDLE
  A0: add r10, r2, r3 o4>A1
{ A1: add r10, r2, r3 d4>A0 | A2: add r10, r4, r3 o4>A3 }
{ A3: add r10, r4, r3 d4>A2 | A0: add r14, r2, r3 o7>A1 }
{ A1: add r14, r2, r3 d7>A0 | A2: add r15, r4, r4 o7>A3 }
  A3: add r15, r4, r4 d7>A2
  L0: st.d r14, p7+=8 | L1: st.w r10, p7, 8
  L0: ld.w r0, p7+=8

; SAME-BUNDLE DUPLICATE ON A REGISTER ITS REFREG OPENED
{ A0: add r60, r0, case25b o15>A1 | A1: add r60, r0, case25b d15>A0 }
  A0: add r10, r2, r3 o4>A1
{ A2: add r11, r10, r2 o4>A1 | A1: add r11, r10, r2 d4>A2 }
case25b:

; TWO WRITES OF ONE REGISTER (ILLEGAL SYLLABLE)
{ A0: add r60, r0, case25c o15>A1 | A1: add r60, r0, case25c d15>A0 }
{ A0: add r12, r2, r3 o0>A1 | A1: add r12, r2, r3 d0>A0 | A2: sub r12, r2, r3 o1>A3 | A3: sub r12, r2, r3 d1>A2 }
case25c:
{ A0: add r60, r0, case25d o15>A1 | A1: add r60, r0, case25d d15>A0 }
{ A0: add r12, r2, r3 o0>A1 | A1: add r12, r2, r3 d0>A0 | L0: ld.w r12, p0, 0 }
case25d:
{ A0: add r60, r0, case25e o15>A1 | A1: add r60, r0, case25e d15>A0 }
  L0: ld.d r12, p0, 0 | L1: ld.w r13, p0, 0
case25e:

; RULE 3, DUPLICATE WITHOUT A MATCHING ENTRY
{ A0: add r60, r0, case26 o15>A1 | A1: add r60, r0, case26 d15>A0 }  ; free entry
  A1: add r12, r2, r3 d9>A0
case26:
{ A0: add r60, r0, case27 o15>A1 | A1: add r60, r0, case27 d15>A0 }  ; writer slot is not RefFU
  A0: add r10, r2, r3 o0>A1
  A2: add r10, r2, r3 d0>A3
case27:
{ A0: add r60, r0, case28 o15>A1 | A1: add r60, r0, case28 d15>A0 }  ; operator class differs
  A0: add r10, r2, r3 o0>A1
  A1: sll r10, r2, r3 d0>A0
case28:

; RULE 4, REFFU
{ A0: add r60, r0, case29 o15>A1 | A1: add r60, r0, case29 d15>A0 }  ; original names its own slot
  A0: add r12, r2, r3 o5>A0
case29:
{ A0: add r60, r0, case30 o15>A1 | A1: add r60, r0, case30 d15>A0 }  ; duplicate names its own slot
  A0: add r12, r2, r3 o5>A1
  A1: add r12, r2, r3 d5>A1
case30:
{ A0: add r60, r0, case31 o15>A1 | A1: add r60, r0, case31 d15>A0 }  ; same-bundle pair naming its own slots
{ A2: add r12, r2, r3 o6>A2 | A3: add r12, r2, r3 d6>A3 }
case31:

; END
  B: csrr r62, trfopen
  L0: st.w r62, p7, 0
  B: halt

; HANDLER
handler:
  B: csrr r50, cause
  B: csrr r51, tval
  L0: st.d r50, p6+=8 | B: trfdrop 0
  B: csrw epc, r60
  B: rte

.org TABLE
.word 0x00001234, 0x00000011
.word 0x7fff8001, 0xa5a50f0f
