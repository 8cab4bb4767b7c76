.equ OUT, 0x20000
.equ LOG, 0x20400
.equ TABLE, 0x21000

; SETUP
  L0: pseti p7, OUT | L1: pseti p6, LOG
  L0: pseti p0, TABLE | L1: pseti p5, TABLE+1
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59

; TRAP AS THE LAST BUNDLE OF A LOOP BODY
  B: loop0 trap_last_end, 3
{ A0: add r1, r1, 1 o1>A1 | A1: add r1, r1, 1 d1>A0 }
trap_last_end:
  B: trap 0x11
  L0: st.w r1, p7+=4

; TRAP AS THE FIRST BUNDLE OF A LOOP BODY
  B: loop1 trap_first_end, 2
  B: trap 0x22
trap_first_end:
{ A2: add r2, r2, 3 o2>A3 | A3: add r2, r2, 3 d2>A2 }
  L0: st.w r2, p7+=4

; MISALIGNED LOAD IN THE LAST BUNDLE, HANDLER FIXES THE POINTER
  B: loop0 mis_end, 3
{ A0: add r3, r3, 5 o3>A1 | A1: add r3, r3, 5 d3>A0 }
mis_end:
  L0: ld.w r4, p5+=4
  L0: st.w r3, p7+=4 | L1: st.w r4, p7, 4
  L0: ld.w r0, p7+=4

; SYNC AND CSRW IN THE LAST BUNDLE OF A LOOP BODY
  B: loop1 sync_end, 4
{ A0: add r5, r5, 1 o4>A1 | A1: add r5, r5, 1 d4>A0 }
sync_end:
  B: sync
  B: loop0 csrw_end, 3
{ A0: add r6, r6, 1 o5>A1 | A1: add r6, r6, 1 d5>A0 }
csrw_end:
  B: csrw scratch, r6
  L0: st.w r5, p7+=4 | L1: st.w r6, p7, 4
  L0: ld.w r0, p7+=4

; CSRW LC0 INSIDE A BODY
  B: loop0 lc_end, 10
{ A0: add r7, r7, 1 o6>A1 | A1: add r7, r7, 1 d6>A0 }
  B: csrw lc0, r9
lc_end:
{ A2: add r8, r8, 1 o7>A3 | A3: add r8, r8, 1 d7>A2 }
  L0: st.w r7, p7+=4 | L1: st.w r8, p7, 4
  L0: ld.w r0, p7+=4

; LOOP BY REGISTER WITH A ZERO COUNT, THEN A COUNT READ IN THE BODY
  B: loop1 zero_end, r0
  B: csrr r10, lc1
zero_end:
{ A0: add r11, r11, 1 o8>A1 | A1: add r11, r11, 1 d8>A0 }
  L0: st.w r10, p7+=4 | L1: st.w r11, p7, 4
  L0: ld.w r0, p7+=4

; NESTED TRAPS UNTIL THE DEPTH OVERFLOWS
{ A0: add r49, r0, 1 o9>A1 | A1: add r49, r0, 1 d9>A0 }
  B: trap 0x33
  B: halt

handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, status
  B: csrr r53, lc0
  B: csrr r54, lc1
  L0: st.w r50, p6+=4 | L1: st.w r51, p6, 4
  L0: st.w r52, p6+=4 | L1: st.w r53, p6, 4
  L0: st.w r54, p6+=8
{ A0: sub r55, r50, 3 o10>A1 | A1: sub r55, r50, 3 d10>A0 }
  B: br.eqz r55, fix_pointer
  B: br.nez r49, nest
  B: rte
fix_pointer:
  L0: pseti p5, TABLE
  B: rte
nest:
{ A0: sub r56, r50, 6 o11>A1 | A1: sub r56, r50, 6 d11>A0 }
  B: br.eqz r56, overflow
  B: trap 0x44
overflow:
  B: csrr r57, mcause
  B: csrr r58, tval
  L0: st.w r57, p6+=4 | L1: st.w r58, p6, 4
  B: halt

.org TABLE
.word 0x11111111, 0x22222222, 0x33333333, 0x44444444, 0x55555555, 0x66666666
