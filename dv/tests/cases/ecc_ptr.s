.equ DATA, 0x24000
.equ LOG, 0x25000
.equ OUT, 0x25800

; Pointer-file errors from the settings, index 8 * kind + register:
; before fetch P2 and M3 with one bad bit, B5, M2, L4 and P7 with two.
; After the commit of arm_m6 one bad bit in M6, after arm_p1 and arm_l3
; two in P1 and L3. Every machine check goes to the repair routine in r31,
; which rewrites the pointer and returns to the faulting bundle.
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59
  L0: pseti p6, LOG | L1: pseti p0, DATA
  L0: pseti p4, OUT

; CORRECTED BEFORE FETCH
; P2 and M3 still hold zero, so the load must read DATA + 0.
  L0: pget r10, p2 | L1: pget r11, m3
  L0: ld.w r12, p0+m3
{ A0: add r40, r40, 1 o1>A1 | A1: add r40, r40, 1 d1>A0 }
{ A2: add r41, r41, 2 o2>A3 | A3: add r41, r41, 2 d2>A2 }
  B: csrr r13, ecccount
  L0: st.d r10, p4, 0 | L1: st.d r12, p4, 8

; P7 WRITTEN OVER ITS UNCORRECTABLE WORD
  L0: pseti p7, DATA + 0x20
  L0: ld.w r14, p7+=4
  L0: ld.w r15, p7, 0
  L0: st.d r14, p4, 16

; B5 UNCORRECTABLE AND NEVER USED
; Neither a linear load through P5 nor its update reads B5.
  L0: pseti p5, DATA + 0x30
  L0: ld.w r16, p5, 8
  L0: ld.w r17, p5+=4
  L0: pget r18, p5
  L0: st.d r16, p4, 24 | L1: st.w r18, p4, 32

; M6 CORRECTED AFTER A RUN OF ITS OWN
  L0: pseti m6, 8 | L1: pseti p1, DATA + 0x40
{ A0: add r40, r40, 1 o1>A1 | A1: add r40, r40, 1 d1>A0 }
arm_m6:
{ A2: add r41, r41, 2 o2>A3 | A3: add r41, r41, 2 d2>A2 }
{ A0: add r42, r40, r41 o3>A1 | A1: add r42, r40, r41 d3>A0 }
{ A2: add r43, r42, 1 o4>A3 | A3: add r43, r42, 1 d4>A2 }
{ A0: add r44, r43, 1 o5>A1 | A1: add r44, r43, 1 d5>A0 }
{ A2: add r45, r44, 1 o6>A3 | A3: add r45, r44, 1 d6>A2 }
{ A0: add r46, r45, 1 o7>A1 | A1: add r46, r45, 1 d7>A0 }
{ A2: add r47, r46, 1 o8>A3 | A3: add r47, r46, 1 d8>A2 }
{ A0: add r48, r47, 1 o9>A1 | A1: add r48, r47, 1 d9>A0 }
  L0: ld.w r20, p1+=m6
  L0: ld.w r21, p1, 0 | L1: pget r22, m6
{ A2: add r49, r48, 1 o10>A3 | A3: add r49, r48, 1 d10>A2 }
{ A0: add r50, r49, 1 o11>A1 | A1: add r50, r49, 1 d11>A0 }
{ A2: add r51, r50, 1 o12>A3 | A3: add r51, r50, 1 d12>A2 }
{ A0: add r52, r51, 1 o13>A1 | A1: add r52, r51, 1 d13>A0 }
  B: csrr r23, ecccount
  L0: st.d r20, p4, 40 | L1: st.d r22, p4, 48

; P1 UNCORRECTABLE AFTER arm_p1
arm_p1:
{ A0: add r31, r0, fix_p1 o1>A1 | A1: add r31, r0, fix_p1 d1>A0 }
{ A2: add r41, r41, 2 o2>A3 | A3: add r41, r41, 2 d2>A2 }
{ A0: add r42, r40, r41 o3>A1 | A1: add r42, r40, r41 d3>A0 }
{ A2: add r43, r42, 1 o4>A3 | A3: add r43, r42, 1 d4>A2 }
{ A0: add r44, r43, 1 o5>A1 | A1: add r44, r43, 1 d5>A0 }
{ A2: add r45, r44, 1 o6>A3 | A3: add r45, r44, 1 d6>A2 }
{ A0: add r46, r45, 1 o7>A1 | A1: add r46, r45, 1 d7>A0 }
{ A2: add r47, r46, 1 o8>A3 | A3: add r47, r46, 1 d8>A2 }
{ A0: add r48, r47, 1 o9>A1 | A1: add r48, r47, 1 d9>A0 }
{ A2: add r49, r48, 1 o10>A3 | A3: add r49, r48, 1 d10>A2 }
  L0: ld.w r24, p1, 4
  L0: st.w r24, p4, 56

; L3 UNCORRECTABLE AFTER arm_l3, READ BY A CIRCULAR UPDATE
  L0: pseti p3, DATA + 0x80 | L1: pseti b3, DATA + 0x80
  L0: pseti l3, 16
{ A0: add r31, r0, fix_l3 o1>A1 | A1: add r31, r0, fix_l3 d1>A0 }
arm_l3:
{ A2: add r41, r41, 2 o2>A3 | A3: add r41, r41, 2 d2>A2 }
{ A0: add r42, r40, r41 o3>A1 | A1: add r42, r40, r41 d3>A0 }
{ A2: add r43, r42, 1 o4>A3 | A3: add r43, r42, 1 d4>A2 }
{ A0: add r44, r43, 1 o5>A1 | A1: add r44, r43, 1 d5>A0 }
{ A2: add r45, r44, 1 o6>A3 | A3: add r45, r44, 1 d6>A2 }
{ A0: add r46, r45, 1 o7>A1 | A1: add r46, r45, 1 d7>A0 }
{ A2: add r47, r46, 1 o8>A3 | A3: add r47, r46, 1 d8>A2 }
{ A0: add r48, r47, 1 o9>A1 | A1: add r48, r47, 1 d9>A0 }
{ A2: add r49, r48, 1 o10>A3 | A3: add r49, r48, 1 d10>A2 }
  L0: ld.w r25, p3+=8 circ
  L0: ld.w r26, p3+=8 circ
  L0: ld.w r27, p3, 0
  L0: st.d r26, p4, 64 | L1: st.w r25, p4, 72

; M2 AND L4 UNCORRECTABLE SINCE RESET
{ A0: add r31, r0, fix_m2 o1>A1 | A1: add r31, r0, fix_m2 d1>A0 }
  L0: ld.w r28, p0+=m2
{ A0: add r31, r0, fix_l4 o1>A1 | A1: add r31, r0, fix_l4 d1>A0 }
  L0: pget r38, l4 | L1: pget r39, p0
  L0: st.w r28, p4, 76 | L1: st.d r38, p4, 80

; ECCCOUNT AND STATUS AT THE END
  B: csrr r32, ecccount
  B: csrr r33, status
  L0: st.d r32, p4, 88
  B: halt

; MACHINE CHECK HANDLER
.align 32
handler:
  B: csrr r34, cause
  B: csrr r35, mcause
  B: csrr r36, epc
  B: csrr r37, tval
  L0: st.d r34, p6+=16 | L1: st.d r36, p6, 8
  B: jr r31

fix_p1:
  L0: pseti p1, DATA + 0x60
  B: rte
fix_l3:
  L0: pseti l3, 12
  B: rte
fix_m2:
  L0: pseti m2, 0x10
  B: rte
fix_l4:
  L0: pseti l4, 0x1234
  B: rte

.org DATA
.word 0x11110000, 0x11110004, 0x11110008, 0x1111000c
.word 0x11110010, 0x11110014, 0x11110018, 0x1111001c
.word 0x11110020, 0x11110024, 0x11110028, 0x1111002c
.word 0x11110030, 0x11110034, 0x11110038, 0x1111003c
.word 0x11110040, 0x11110044, 0x11110048, 0x1111004c
.word 0x11110050, 0x11110054, 0x11110058, 0x1111005c
.word 0x11110060, 0x11110064, 0x11110068, 0x1111006c
.word 0x11110070, 0x11110074, 0x11110078, 0x1111007c
.word 0x11110080, 0x11110084, 0x11110088, 0x1111008c
.word 0x11110090, 0x11110094, 0x11110098, 0x1111009c
