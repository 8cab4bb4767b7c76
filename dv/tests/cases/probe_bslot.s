.equ OUT, 0x20000
.equ TABLE, 0x21000
.equ EXT, 0x80000000

; SETUP
  L0: pseti p7, OUT | L1: pseti p0, TABLE
  L0: pseti p1, EXT
{ A1: add r9, r0, 0x10 o0>A2 | A2: add r9, r0, 0x10 d0>A1 }
  B: csrw faultvec, r9

; CSRW RIGHT AFTER EACH PRODUCER CLASS
{ A0: add r10, r0, 0x101 o1>A1 | A1: add r10, r0, 0x101 d1>A0 }
  B: csrw scratch, r10
  B: csrr r20, scratch
{ A2: mul32 r11, r10, r10 o2>A3 | A3: mul32 r11, r10, r10 d2>A2 }
  B: csrw scratch, r11
  B: csrr r21, scratch
  L0: ld.w r12, p0, 0
  B: csrw scratch, r12
  B: csrr r22, scratch
  L0: pget r13, p7
  B: csrw scratch, r13
  B: csrr r23, scratch
  L0: ld.w r14, p1, 0
  B: csrw scratch, r14
  B: csrr r24, scratch
  A0: sub r15, r12, r10 o3>A1
  A1: sub r15, r12, r10 d3>A0
  B: csrw scratch, r15
  B: csrr r25, scratch
  L0: st.d r20, p7+=8 | L1: st.d r22, p7, 8
  L0: st.d r24, p7+=16

; BRANCH AND JUMP ON FRESH VALUES, A1 ADD MARKED
  A2: add r16, r0, back o4>A1
  A1: add r16, r0, back d4>A2
  B: jr r16
  B: halt
back:
  B: call r17, leaf
  B: jr r17
  B: halt
leaf:
  B: csrr r18, cycle
  B: br.eqz r18, wrong
  L0: st.w r17, p7+=4
  B: loop0 body_end, r12
body_end:
{ A0: add r19, r19, 1 o5>A2 | A2: add r19, r19, 1 d5>A0 }
  L0: st.w r19, p7+=4
  B: halt
wrong:
  L0: st.w r18, p7+=4
  B: halt

.org TABLE
.word 0x00000003, 0x00000000
.org EXT
.word 0xfeedface, 0
