.equ OUT, 0x20100
.equ STORES, 0x20200
.equ DATA, 0x21000
.equ VALUES, 0x21100

; SETUP
; VOTECFG keeps its reset value (weight 8, threshold 12, clear run 8) and
; the leak is off.
  L0: pseti p1, DATA | L1: pseti p2, STORES | L2: pseti p3, OUT
  L0: pseti m5, handler | L2: pseti p4, VALUES
  L0: pget r63, m5 | L2: ld.d r28, p4+=8
  L2: ld.d r30, p4+=8
  L2: ld.d r32, p4+=8
  L2: ld.d r34, p4+=8
  L2: ld.d r36, p4+=8
  B: csrw leakperiod, r0
  B: csrw tvec, r63
  B: csrr r20, faultvec

; Bundles discarded behind a CSRW still generate in E1, so the flips stay
; clear of that window.
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; LOADS ON L0
; The replay of vote_load and the seven loads after it are eight agreeing
; compares for the outvoted generator, so its mark clears at the commit of
; clear_load. Address bit 6 is set only in check_load.
vote_load:
  L0: ld.w r10, p1+=8
  L0: ld.w r11, p1+=8 | B: csrr r21, faultvec
  L0: ld.w r12, p1+=8
  L0: ld.w r13, p1+=8
  L0: ld.w r14, p1+=8
  L0: ld.w r15, p1+=8
  L0: ld.w r16, p1+=8
clear_load:
  L0: ld.w r17, p1+=8
check_load:
  L0: ld.w r18, p1+=8
  B: csrr r22, faultvec
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; STORES ON L1
vote_store:
  L1: st.w r28, p2+=8
  L1: st.w r29, p2+=8 | B: csrr r23, faultvec
  L1: st.w r30, p2+=8
  L1: st.w r31, p2+=8
  L1: st.w r32, p2+=8
  L1: st.w r33, p2+=8
  L1: st.w r34, p2+=8
clear_store:
  L1: st.w r35, p2+=8
check_store:
  L1: st.w r36, p2+=8
  B: csrr r24, faultvec
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; FAULT STATE
  B: csrr r25, faultperm
  B: csrr r26, gencount0
  B: csrr r27, gencount2
  B: csrr r38, gencount3
  B: csrr r39, gencount5
  B: csrr r40, flogstat
  L2: st.d r10, p3+=8
  L2: st.d r12, p3+=8
  L2: st.d r14, p3+=8
  L2: st.d r16, p3+=8
  L2: st.w r18, p3+=8
  L2: st.d r20, p3+=8
  L2: st.d r22, p3+=8
  L2: st.d r24, p3+=8
  L2: st.d r26, p3+=8
  L2: st.d r38, p3+=8
  L2: st.w r40, p3+=8
  B: halt

; HANDLER
; A trap stops the program with its cause, code and EPC in registers.
.align 32
handler:
  B: csrr r60, cause
  B: csrr r61, mcause
  B: csrr r62, epc
  B: csrr r59, faultvec
  L2: st.d r60, p3, 0x100
  L2: st.d r62, p3, 0x108
  L2: st.w r59, p3, 0x110
  B: halt

.org DATA
  .dword 0x7d3a11c2e4f08b65, 0x19e62ba8c05d7f34, 0xa4c7305f9b21e6d8, 0x5e0b94d17a3c62f9
  .dword 0xc28f6e01d54a93b7, 0x3b91d7a46e08f52c, 0xe6504c3b29d1a87f, 0x82fa1d6b07c3e594
  .dword 0x4f1ec8930ab67d25, 0xd9a3527e81f40c6b, 0x6c08f3b5d21e974a, 0xb75d09a6e38c41f2
  .dword 0x0e94b2c57f6a38d1, 0x91c6e07d4b25af83, 0x2a7f85e3c90d16b4, 0xf3481dba6527c09e

.org VALUES
  .dword 0x11111111a0a0a0a0, 0x33333333b1b1b1b1, 0x55555555c2c2c2c2, 0x77777777d3d3d3d3
  .dword 0x99999999e4e4e4e4
