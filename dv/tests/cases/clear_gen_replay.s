.equ OUT, 0x20100
.equ DATA, 0x21000
.equ VALUES, 0x21100
.equ VOTECFG_RUN1, 0x10c08
.equ VOTECFG_RUN8, 0x80c08

; SETUP
; The leak is off. Address bit 6 is set only in check_replay and
; check_arith.
  L0: pseti p1, DATA | L1: pseti p2, VALUES | L2: pseti p3, DATA + 0x38
  L0: pseti m5, handler | L1: pseti m6, VOTECFG_RUN1
  L0: pget r63, m5 | L1: pget r50, m6 | L2: pseti m7, VOTECFG_RUN8
  L0: pseti p7, OUT | L1: ld.d r2, p2, 0 | L2: pget r51, m7
  B: csrw leakperiod, r0
  B: csrw tvec, r63
  B: csrw votecfg, r50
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

; CLEAR IN A REPLAYED BUNDLE
; With a clear run of 1 the replay of vote_replay clears the mark of the
; AGU of L2, and check_replay follows it out of the replay buffer.
vote_replay:
  L2: ld.w r10, p3+=8
check_replay:
  L2: ld.w r11, p3+=8
  B: csrr r21, faultvec
  B: csrw votecfg, r51
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; CLEAR IN A BUNDLE WITH AN ARITHMETIC VOTE
; The AGU of L0 is outvoted at vote_load. Its eighth agreeing compare
; comes in clear_arith, which commits with the majority of an ALU vote,
; and the younger bundles issue again from the replay buffer.
vote_load:
  L0: ld.w r12, p1+=8
  L0: ld.w r13, p1+=8 | B: csrr r22, faultvec
  L0: ld.w r14, p1+=8
  L0: ld.w r15, p1+=8
  L0: ld.w r16, p1+=8
  L0: ld.w r17, p1+=8
  L0: ld.w r18, p1+=8
clear_arith:
{ A0: add r30, r2, r3 o0>A1 | A1: add r30, r2, r3 d0>A0 | L0: ld.w r19, p1+=8 }
check_arith:
  L0: ld.w r24, p1+=8
  B: csrr r23, faultvec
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
  B: csrr r27, gencount1
  B: csrr r28, gencount3
  B: csrr r29, gencount4
  B: csrr r31, flogstat
  L1: st.d r10, p7+=8
  L1: st.d r12, p7+=8
  L1: st.d r14, p7+=8
  L1: st.d r16, p7+=8
  L1: st.d r18, p7+=8
  L1: st.d r20, p7+=8
  L1: st.d r22, p7+=8
  L1: st.d r24, p7+=8
  L1: st.d r26, p7+=8
  L1: st.d r28, p7+=8
  L1: st.d r30, p7+=8
  B: halt

; HANDLER
; A trap stops the program with its cause, code and EPC in memory.
.align 32
handler:
  B: csrr r60, cause
  B: csrr r61, mcause
  B: csrr r62, epc
  B: csrr r59, faultvec
  L1: st.d r60, p7, 0x100
  L1: st.d r62, p7, 0x108
  L1: st.w r59, p7, 0x110
  B: halt

.org DATA
  .dword 0x7d3a11c2e4f08b65, 0x19e62ba8c05d7f34, 0xa4c7305f9b21e6d8, 0x5e0b94d17a3c62f9
  .dword 0xc28f6e01d54a93b7, 0x3b91d7a46e08f52c, 0xe6504c3b29d1a87f, 0x82fa1d6b07c3e594
  .dword 0x4f1ec8930ab67d25, 0xd9a3527e81f40c6b

.org VALUES
  .dword 0x11111111a0a0a0a0
