.equ LOG, 0x20000
.equ OUT, 0x20100
.equ TABLE, 0x21000

; SETUP
; r2 1.25, r3 -3.5, r4 0.1, r5 1e30, r30 to r38 the fault-free results
  L0: pseti p0, TABLE | L1: pseti p6, LOG
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.w r59, p0, 16 | L1: pseti p7, OUT
  B: csrw tvec, r59
  L0: ld.w r58, p0, 20 | L1: ld.d r30, p0, 24
  L0: ld.d r32, p0, 32 | L1: ld.d r34, p0, 40
  L0: ld.d r36, p0, 48 | L1: ld.w r38, p0, 56
  B: csrw faultvec, r58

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

; ONE PAIR ON EACH TWO OF THE FMA SLOTS
pair01:
{ A0: fmadd r10, r2, r3, r4 o0>A1 | A1: fmadd r10, r2, r3, r4 d0>A0 }
pair12:
{ A1: fmul r11, r3, r5 o1>A2 | A2: fmul r11, r3, r5 d1>A1 }
pair20:
{ A2: fsub r12, r3, r2 o2>A0 | A0: fsub r12, r3, r2 d2>A2 }

; SPLIT PAIR
split_orig:
  A0: fnmadd r13, r2, r5, r3 o3>A2
  B: bnop
split_dup:
  A2: fnmadd r13, r2, r5, r3 d3>A0

; THIRD SLOT BUSY
; A mismatch of A0 and A1 is voted on A2, which holds a split original in the
; same bundle and an FMA in each of the three bundles behind it.
busy:
{ A0: fadd r14, r4, r2 o4>A1 | A1: fadd r14, r4, r2 d4>A0 | A2: fmsub r15, r3, r4, r2 o5>A0 }
{ A2: fmul r16, r2, r2 o6>A1 | A1: fmul r16, r2, r2 d6>A2 | A0: fmsub r15, r3, r4, r2 d5>A2 }
{ A2: fadd r17, r3, r3 o7>A0 | A0: fadd r17, r3, r3 d7>A2 }
{ A2: fnmsub r18, r2, r4, r5 o8>A1 | A1: fnmsub r18, r2, r4, r5 d8>A2 }

; EVERY RESULT IS THE FAULT-FREE ONE
; Only the ALU and the B slot are used here, so no fault reaches the check.
{ A0: xor r20, r10, r30 o0>A3 | A3: xor r20, r10, r30 d0>A0 }
{ A1: xor r21, r11, r31 o0>A3 | A3: xor r21, r11, r31 d0>A1 }
{ A2: xor r22, r12, r32 o0>A3 | A3: xor r22, r12, r32 d0>A2 }
{ A0: xor r23, r13, r33 o0>A3 | A3: xor r23, r13, r33 d0>A0 }
{ A1: xor r24, r14, r34 o0>A3 | A3: xor r24, r14, r34 d0>A1 }
{ A2: xor r25, r15, r35 o0>A3 | A3: xor r25, r15, r35 d0>A2 }
{ A0: xor r26, r16, r36 o0>A3 | A3: xor r26, r16, r36 d0>A0 }
{ A1: xor r27, r17, r37 o0>A3 | A3: xor r27, r17, r37 d0>A1 }
{ A2: xor r28, r18, r38 o0>A3 | A3: xor r28, r18, r38 d0>A2 }
{ A0: or r20, r20, r21 o0>A3 | A3: or r20, r20, r21 d0>A0 }
{ A1: or r22, r22, r23 o0>A3 | A3: or r22, r22, r23 d0>A1 }
{ A2: or r24, r24, r25 o0>A3 | A3: or r24, r24, r25 d0>A2 }
{ A0: or r26, r26, r27 o0>A3 | A3: or r26, r26, r27 d0>A0 }
{ A1: or r20, r20, r22 o0>A3 | A3: or r20, r20, r22 d0>A1 }
{ A2: or r24, r24, r26 o0>A3 | A3: or r24, r24, r26 d0>A2 }
{ A0: or r20, r20, r28 o0>A3 | A3: or r20, r20, r28 d0>A0 }
{ A1: or r20, r20, r24 o0>A3 | A3: or r20, r20, r24 d0>A1 }
  B: br.nez r20, wrong
  L0: st.d r10, p7, 0 | L1: st.d r12, p7, 8
  L0: st.d r14, p7, 16 | L1: st.d r16, p7, 24
  L0: st.w r18, p7, 32 | B: csrr r39, flags
  L0: st.w r39, p7, 36

; VOTE STATE
; FAULTVEC, FAULTPERM, FLOGSTAT, the buckets of A0 to A2, words 1 to 7 of
; records 0 and 1, and the FMA fault counters of A0 to A2.
  B: csrr r40, 0x020
  B: csrr r41, 0x021
  B: csrr r42, 0x02c
  B: csrr r43, 0x028
  B: csrr r44, 0x029
  B: csrr r45, 0x02a
  B: csrr r46, 0x053
  B: csrr r47, 0x057
  B: csrr r48, 0x05b
  L0: st.d r40, p7, 40 | L1: st.d r42, p7, 48
  L0: st.d r44, p7, 56 | L1: st.d r46, p7, 64
  L0: st.w r48, p7, 72 | B: csrw 0x02d, r0
  B: csrr r50, 0x061
  B: csrr r51, 0x062
  B: csrr r52, 0x063
  B: csrr r53, 0x064
  B: csrr r54, 0x065
  B: csrr r55, 0x066
  B: csrr r56, 0x067
  L0: pseti p5, 1
  L0: pget r57, p5
  B: csrw 0x02d, r57
  B: csrr r40, 0x061
  B: csrr r41, 0x062
  B: csrr r42, 0x063
  B: csrr r43, 0x064
  B: csrr r44, 0x065
  B: csrr r45, 0x066
  B: csrr r46, 0x067
  L0: st.d r50, p7, 80 | L1: st.d r52, p7, 88
  L0: st.d r54, p7, 96 | L1: st.w r56, p7, 104
  L0: st.d r40, p7, 112 | L1: st.d r42, p7, 120
  L0: st.d r44, p7, 128 | L1: st.w r46, p7, 136
  B: halt

wrong:
  B: trap 0xbad

; MACHINE-CHECK HANDLER
; Uses only the B and load-store slots, so a stuck operator cannot reach it.
handler:
  B: csrr r50, cause
  B: csrr r51, mcause
  B: csrr r52, epc
  B: csrr r53, tval
  L0: st.d r50, p6, 0 | L1: st.d r52, p6, 8
  B: csrr r40, 0x020
  B: csrr r42, 0x02c
  L0: st.w r40, p6, 16 | L1: st.w r42, p6, 20
  B: halt

.org TABLE
.word 0x3fa00000, 0xc0600000
.word 0x3dcccccd, 0x7149f2ca
.word handler, 0
.word 0xc088cccd, 0xf230b471, 0xc0980000, 0xf17c6f7c
.word 0x3faccccd, 0xbfcccccd, 0x3fc80000, 0xc0e00000
.word 0x7149f2ca
