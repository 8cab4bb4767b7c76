.equ OUT, 0x20100
.equ STORES, 0x20200
.equ DATA, 0x21000
.equ VALUES, 0x21100
.equ KEEP_CHK0, 0x20000
.equ RETIRE_L1, 0x260000

; SETUP
; VOTECFG keeps its reset value (weight 8, threshold 12, clear run 8) and
; the leak is off.
  L0: pseti p7, OUT | L1: pseti p2, STORES | L2: pseti p3, DATA
  L0: pseti m5, handler | L1: pseti m6, KEEP_CHK0 | L2: pseti p4, VALUES
  L0: pget r63, m5 | L1: pget r50, m6 | L2: ld.d r28, p4+=8
  L0: pseti m7, RETIRE_L1 | L2: ld.d r30, p4+=8
  L0: pget r51, m7 | L2: ld.d r32, p4+=8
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

; LOADS ON L2
; The AGU of L2 is outvoted at vote_load. The eighth agreeing compare comes
; with a FAULTVEC write that retires the checker in L0, the other copy of
; L2, and leaves the AGU of L2 clear.
vote_load:
  L2: ld.w r10, p3+=8
  L2: ld.w r11, p3+=8 | B: csrr r21, faultvec
  L2: ld.w r12, p3+=8
  L2: ld.w r13, p3+=8
  L2: ld.w r14, p3+=8
  L2: ld.w r15, p3+=8
  L2: ld.w r16, p3+=8
  L2: ld.w r17, p3+=8 | B: csrw faultvec, r50
check_load:
  L2: ld.w r18, p3+=8
  B: csrr r22, faultvec
  B: csrr r23, faultperm
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; STORES ON L1
; The AGU of L1 is outvoted at vote_store. The write with its eighth
; agreeing compare keeps the AGU of L1 and retires the checker in L2 as
; well, so the store at check_store has both copies marked.
vote_store:
  L1: st.w r28, p2+=8
  L1: st.w r29, p2+=8 | B: csrr r24, faultvec
  L1: st.w r30, p2+=8
  L1: st.w r31, p2+=8
  L1: st.w r32, p2+=8
  L1: st.w r33, p2+=8
  L1: st.w r34, p2+=8
  L1: st.w r35, p2+=8 | B: csrw faultvec, r51
check_store:
  L1: st.w r36, p2+=8
  B: halt

; HANDLER
; The machine check of check_store ends the program with its cause, code,
; EPC and the fault state in memory.
.align 32
handler:
  B: csrr r40, cause
  B: csrr r41, mcause
  B: csrr r42, epc
  B: csrr r43, faultvec
  B: csrr r44, faultperm
  B: csrr r45, gencount2
  B: csrr r46, gencount4
  B: csrr r47, flogstat
  L0: st.d r10, p7+=8
  L0: st.d r12, p7+=8
  L0: st.d r14, p7+=8
  L0: st.d r16, p7+=8
  L0: st.w r18, p7+=8
  L0: st.d r20, p7+=8
  L0: st.d r22, p7+=8
  L0: st.w r24, p7+=8
  L0: st.d r40, p7+=8
  L0: st.d r42, p7+=8
  L0: st.d r44, p7+=8
  L0: st.d r46, p7+=8
  B: halt

.org DATA
  .dword 0x7d3a11c2e4f08b65, 0x19e62ba8c05d7f34, 0xa4c7305f9b21e6d8, 0x5e0b94d17a3c62f9
  .dword 0xc28f6e01d54a93b7, 0x3b91d7a46e08f52c, 0xe6504c3b29d1a87f, 0x82fa1d6b07c3e594
  .dword 0x4f1ec8930ab67d25, 0xd9a3527e81f40c6b

.org VALUES
  .dword 0x11111111a0a0a0a0, 0x33333333b1b1b1b1, 0x55555555c2c2c2c2, 0x77777777d3d3d3d3
  .dword 0x99999999e4e4e4e4
