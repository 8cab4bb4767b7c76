.equ OUT, 0x20000
.equ LOG, 0x20400
.equ TABLE, 0x21000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: pseti p6, LOG | L1: pseti m1, 8
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0 }
  B: csrw tvec, r59

; POST-INCREMENTS BEHIND A TRAP AT C, WITH A READER RIGHT BEHIND EACH
  L0: ld.w r40, p0, 2 | B: bnop
  L0: ld.w r10, p0+=4
  L1: ld.w r11, p0+=m1
  L0: pget r12, p0 | L1: ld.w r13, p0, 0
  L0: st.w r12, p7+=4 | L1: st.w r13, p7, 4
  L0: ld.w r0, p7+=4

; THE SAME BEHIND SYNC AND CSRW
  B: sync
  L0: ld.w r14, p0+=4
  L1: pset p0, r12
  L0: pget r15, p0
  L0: st.w r15, p7+=4
  B: csrw scratch, r15
  L1: ld.w r16, p0+=m1 | L0: pseti m1, 12
  L0: ld.w r17, p0+=m1
  L0: pget r18, p0 | L1: pget r19, m1
  L0: st.w r18, p7+=4 | L1: st.w r19, p7, 4
  L0: ld.w r0, p7+=4

; POST-INCREMENT ON THE WRONG PATH OF A TAKEN BRANCH
  B: br skip
  L0: ld.w r20, p0+=64
  L1: pseti p0, 0x20800
skip:
  L0: pget r21, p0
  L0: st.w r21, p7+=4

; CIRCULAR UPDATE BEHIND A TRAP, BASE AND LENGTH CHANGED IN FLIGHT
  L0: pseti b2, TABLE | L1: pseti l2, 16
  L0: pseti p2, TABLE+8
  L0: ld.w r22, p2+=8 circ | B: trap 3
  L0: ld.w r23, p2+=8 circ
  L1: pseti l2, 32
  L0: ld.w r24, p2+=8 circ
  L0: pget r25, p2
  L0: st.w r25, p7+=4
  B: halt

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
.word 0x11111111, 0x22222222, 0x33333333, 0x44444444, 0x55555555, 0x66666666, 0x77777777, 0x88888888
