.equ TABLE, 0x20000
.equ OUT, 0x20100

; OPERANDS
; r2 1.5, r3 2.25, r4 -0.75, r5 3.0, r6 0.1, r7 -7.0
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.d r6, p0, 16

; FMA CONSUMER AT DISTANCE 1 TO 5, ONE SOURCE POSITION EACH
{ A0: fmul r10, r2, r3 o0>A1 | A1: fmul r10, r2, r3 d0>A0 }
{ A1: fmadd r11, r10, r3, r4 o1>A2 | A2: fmadd r11, r10, r3, r4 d1>A1 }

{ A2: fmul r12, r2, r5 o0>A0 | A0: fmul r12, r2, r5 d0>A2 }
  B: bnop
{ A0: fmsub r13, r3, r12, r4 o1>A2 | A2: fmsub r13, r3, r12, r4 d1>A0 }

{ A1: fadd r14, r2, r6 o0>A0 | A0: fadd r14, r2, r6 d0>A1 }
  B: bnop
  B: bnop
{ A2: fnmsub r15, r2, r3, r14 o1>A1 | A1: fnmsub r15, r2, r3, r14 d1>A2 }

{ A0: fsub r16, r7, r6 o0>A2 | A2: fsub r16, r7, r6 d0>A0 }
  B: bnop
  B: bnop
  B: bnop
{ A1: fnmadd r17, r16, r16, r16 o1>A0 | A0: fnmadd r17, r16, r16, r16 d1>A1 }

{ A2: fmul r18, r6, r6 o0>A1 | A1: fmul r18, r6, r6 d0>A2 }
  B: bnop
  B: bnop
  B: bnop
  B: bnop
{ A0: fadd r19, r18, r18 o1>A1 | A1: fadd r19, r18, r18 d1>A0 }
  L0: st.d r10, p7+=16 | L1: st.d r12, p7, 8
  L0: st.d r14, p7+=16 | L1: st.d r16, p7, 8
  L0: st.d r18, p7+=16

; INTEGER CONSUMERS AT DISTANCE 1 TO 4: ALU, SHIFTER, MAC AND A STORE
{ A0: fmul r20, r3, r7 o0>A1 | A1: fmul r20, r3, r7 d0>A0 }
{ A2: xor r21, r20, r5 o1>A3 | A3: xor r21, r20, r5 d1>A2 }
{ A0: fadd r22, r4, r7 o0>A2 | A2: fadd r22, r4, r7 d0>A0 }
  B: bnop
{ A1: srl r23, r22, 7 o1>A3 | A3: srl r23, r22, 7 d1>A1 }
{ A2: fmsub r24, r2, r2, r6 o0>A1 | A1: fmsub r24, r2, r2, r6 d0>A2 }
  B: bnop
  B: bnop
{ A3: mul r25, r24, r24 o1>A0 | A0: mul r25, r24, r24 d1>A3 }
{ A1: fmadd r26, r7, r7, r7 o0>A0 | A0: fmadd r26, r7, r7, r7 d0>A1 }
  L0: st.w r26, p7, 0
  L0: st.w r26, p7, 4
  B: bnop
  L0: st.w r26, p7, 8
  L1: st.w r26, p7, 12
  L0: st.d r20, p7+=16 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16 | L1: st.w r26, p7, 8

; LOAD INTO AN FMA AT DISTANCE 1 TO 3
  L0: ld.w r27, p0, 4
{ A0: fmul r28, r27, r2 o0>A1 | A1: fmul r28, r27, r2 d0>A0 | L0: ld.w r29, p0, 12 }
  B: bnop
{ A1: fadd r30, r29, r28 o1>A2 | A2: fadd r30, r29, r28 d1>A1 }
  L0: st.d r28, p7+=16 | L1: st.w r30, p7, 8

; SPLIT PAIR: THE CONSUMER WAITS FOR THE DUPLICATE
  A0: fmadd r31, r5, r6, r7 o3>A2
  A2: fmadd r31, r5, r6, r7 d3>A0
{ A1: fmul r32, r31, r31 o1>A0 | A0: fmul r32, r31, r31 d1>A1 }
  A1: fsub r33, r31, r5 o4>A2
  B: bnop
  A2: fsub r33, r31, r5 d4>A1
  B: bnop
{ A0: fadd r34, r33, r32 o1>A1 | A1: fadd r34, r33, r32 d1>A0 }

; IN-PLACE SPLIT PAIR: BOTH HALVES READ THE OLD VALUE
{ A0: add r35, r5, 0 o0>A3 | A3: add r35, r5, 0 d0>A0 }
  A2: fmadd r35, r2, r3, r35 o5>A1
  B: bnop
  A1: fmadd r35, r2, r3, r35 d5>A2
  A1: fmadd r35, r2, r3, r35 o6>A0
  A0: fmadd r35, r2, r3, r35 d6>A1
  L0: st.d r32, p7+=16 | L1: st.d r34, p7, 8

; WRITES TO ONE REGISTER BY AN FMA AND A SHORTER OPERATION
; The younger write must reach the consumer, whichever finishes first.
{ A0: fmul r36, r2, r3 o0>A1 | A1: fmul r36, r2, r3 d0>A0 }
{ A2: add r36, r5, 1 o1>A3 | A3: add r36, r5, 1 d1>A2 }
{ A0: add r37, r36, 0 o0>A3 | A3: add r37, r36, 0 d0>A0 }
{ A2: sub r38, r5, 9 o1>A3 | A3: sub r38, r5, 9 d1>A2 }
{ A1: fadd r38, r2, r2 o0>A0 | A0: fadd r38, r2, r2 d0>A1 }
{ A0: add r39, r38, 0 o1>A3 | A3: add r39, r38, 0 d1>A0 }
  B: bnop
  B: bnop
{ A2: add r40, r38, 0 o0>A1 | A1: add r40, r38, 0 d0>A2 }
  L0: st.d r36, p7+=16 | L1: st.d r38, p7, 8
  L0: st.w r40, p7+=8

; HORNER CHAIN: EVERY FMA READS THE ONE BEFORE IT
{ A0: fadd r41, r6, r0 o0>A1 | A1: fadd r41, r6, r0 d0>A0 }
{ A1: fmadd r41, r41, r6, r2 o1>A2 | A2: fmadd r41, r41, r6, r2 d1>A1 }
{ A2: fmadd r41, r41, r6, r3 o2>A0 | A0: fmadd r41, r41, r6, r3 d2>A2 }
{ A0: fmadd r41, r41, r6, r4 o3>A1 | A1: fmadd r41, r41, r6, r4 d3>A0 }
{ A1: fmadd r41, r41, r6, r5 o4>A0 | A0: fmadd r41, r41, r6, r5 d4>A1 }
{ A2: fmadd r41, r41, r7, r6 o5>A1 | A1: fmadd r41, r41, r7, r6 d5>A2 }
{ A0: fmadd r41, r41, r7, r7 o6>A2 | A2: fmadd r41, r41, r7, r7 d6>A0 }

; ONE NEW FMA PER SLOT EVERY CYCLE, INDEPENDENT, NEXT TO MAC32 AND MUL32
{ A0: fmul r42, r2, r3 o0>A1 | A1: fmul r42, r2, r3 d0>A0 | A2: fadd r43, r4, r5 o1>A1 }
{ A0: fmul r44, r4, r5 o2>A2 | A2: fmul r44, r4, r5 d2>A0 | A1: fadd r43, r4, r5 d1>A2 }
{ A0: fmul r45, r6, r7 o3>A1 | A1: fmul r45, r6, r7 d3>A0 | A2: mul32 r46, r5, r7 o4>A3 | A3: mul32 r46, r5, r7 d4>A2 }
{ A2: fmul r47, r3, r7 o5>A1 | A1: fmul r47, r3, r7 d5>A2 | A0: mac32 a1, r5, r5 o6>A3 | A3: mac32 a1, r5, r5 d6>A0 }
{ A0: fadd r48, r42, r44 o7>A1 | A1: fadd r48, r42, r44 d7>A0 }
  L0: st.d r40, p7+=16 | L1: st.d r42, p7, 8
  L0: st.d r44, p7+=16 | L1: st.d r46, p7, 8
  L0: st.w r48, p7+=8

; A BRANCH ON AN FMA RESULT
{ A1: fsub r49, r2, r2 o0>A2 | A2: fsub r49, r2, r2 d0>A1 }
  B: br.nez r49, wrong
{ A0: fmul r50, r7, r7 o0>A1 | A1: fmul r50, r7, r7 d0>A0 }
  B: br.lez r50, wrong
  L0: st.w r49, p7, 0 | L1: st.w r50, p7, 4
  B: halt

wrong:
  B: trap 0xbad

.org TABLE
.word 0x3fc00000, 0x40100000
.word 0xbf400000, 0x40400000
.word 0x3dcccccd, 0xc0e00000
