.equ EXTERNAL, 0x80000000
.equ OUT, 0x20100
.equ TABLE, 0x21000
.equ ACK, 0x3fff8
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; SETUP
  L0: pseti p0, TABLE | L1: pseti p7, OUT | L2: pseti p4, EXTERNAL + 0x200
  L0: pseti p5, OUT + 0x40 | L1: ld.d r2, p0, 0 | L2: ld.d r4, p0, 8
  L0: pseti m7, 0x40c08 | L1: pseti m6, handler | L2: pseti p6, ACK
  L0: pget r1, m7 | L1: pget r59, m6
  L0: pseti m5, 0x500 | L1: pseti m4, 0x4
  L0: pget r43, m5 | L1: pget r44, m4
  L0: pseti m3, 3 | L1: pseti m2, 2
  L0: pget r45, m3 | L1: pget r57, m2
  B: csrw votecfg, r1
  B: csrw leakperiod, r0
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r43
  B: csrw IRQEN0, r44
  B: csrw status, r45
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
before:
  B: bnop

; A LOAD, A STORE AND AN EXTERNAL STORE IN ONE BUNDLE
closes:
  L0: ld.w r10, p0+=0x10 | L1: st.w r2, p7, 0 | L2: st.d r4, p4+=8
after:
  L0: st.w r10, p7, 8 | L1: pget r11, p0 | L2: pget r12, p4
  L0: st.d r10, p5, 0 | L1: ld.w r13, p0, 4 | L2: ld.w r14, p4, -8
  B: bnop
  B: bnop
  L0: st.d r12, p5, 8 | L1: st.w r14, p5, 16

; VOTE STATE
  B: csrr r30, faultvec
  B: csrr r31, faultperm
  B: csrr r32, flogstat
  B: csrr r33, 0x025
  B: csrr r34, 0x026
  B: csrr r35, 0x027
  B: csrw flogsel, r0
  B: csrr r36, flogword2
  B: csrr r37, flogword3
  B: csrr r38, flogword4
  B: csrr r39, flogword5
  B: csrr r40, 0x068
  B: csrr r41, 0x069
  B: csrr r42, 0x06a
  B: halt

; HANDLER
; A machine check stops the program with its cause, code and EPC in
; registers. An interrupt drops source 2 and returns.
.align 32
handler:
  B: csrr r50, cause
  B: csrr r51, mcause
  B: csrr r52, epc
  B: csrr r53, tval
{ A0: sub r54, r50, 6 o0>A1 | A1: sub r54, r50, 6 d0>A0 }
  B: br.eqz r54, stop
  L1: st.w r57, p6, 0
  B: rte
stop:
  B: csrr r55, faultvec
  B: csrr r56, flogstat
  B: halt

.org TABLE
.word 0x12345678, 0x0badf00d
.word 0x5a5a0f0f, 0x00f1e2d3
.word 0x11111111, 0x22222222
.word 0x33333333, 0x44444444
