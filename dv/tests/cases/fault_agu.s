.equ OUT, 0x20100
.equ DATA, 0x21000
.equ VOTECFG_RUN2, 0x20c08

; SETUP
; Only PSETI and PGET run on the load-store slots before the first load.
; The clear run is two compares and the leak is off, so that a generator
; marked by a vote clears in the agreeing section below and is voted again.
  L0: pseti p1, DATA | L1: pseti p2, OUT | L2: pseti p5, DATA + 0x40
  L0: pseti p3, DATA + 0x20 | L1: pseti m3, 8 | L2: pseti p4, OUT
  L0: pseti m7, VOTECFG_RUN2
  L0: pget r1, m7
  B: csrw votecfg, r1
  B: csrw leakperiod, r0

; DRAIN
; Each CSRW restarts fetch at C and discards the four bundles behind it, so
; four bundles without a load-store syllable keep load_l0 out of E1 until
; then. A flip on a discarded pass reaches no compare at C.
  B: bnop
  B: bnop
  B: bnop
  B: bnop

; LOADS AND STORES ON THE THREE SLOTS
load_l0:
  L0: ld.w r10, p1, 0x18
  B: bnop
load_l1:
  L1: ld.d r12, p1, 0x08
  B: bnop
load_l2:
  L2: ld.w r11, p5, 0x0c
store_l1:
  L1: st.w r10, p2+=8
  B: bnop
store_l0:
  L0: st.d r12, p2, 0x10
store_l2:
  L2: st.w r11, p2, 0x20
  L0: ld.w r14, p3+=m3 | L1: ld.w r15, p3, 4 | L2: ld.w r17, p5, 4
  L0: ld.w r16, p3+=m3
  L1: st.d r14, p2+=8
  L1: st.w r16, p2, 0x10 | L2: st.w r17, p2, 0x14
  L0: pget r18, p2 | L1: pget r19, p3 | L2: pget r9, p5
  L0: st.d r18, p2, 0x20 | L2: st.w r9, p2, 0x28

; AGREEING SECTION
; The result of each of these is {pointer, address} = {P, P}, the value
; that the stuck-at variants hold, so a marked generator agrees twice here
; and its mark clears.
  L0: ld.w r20, p1, 0 | L1: ld.w r21, p4, 0 | L2: ld.w r22, p5, 0
  L0: ld.w r20, p1, 0 | L1: ld.w r21, p4, 0 | L2: ld.w r22, p5, 0

; SECOND VOTE
; The mark clears when the second agreeing bundle commits, and the bundles
; then in D to E4 were decoded with it. Eight bundles without an access
; keep the next access behind them, so that it is voted here and the mark
; is permanent before the span.
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
again:
  L0: ld.w r23, p1, 0x1c | L1: ld.w r24, p3, 0 | L2: ld.w r25, p5, 0x10

; TIMED SPAN
span_start:
  L0: ld.d r26, p1, 0x20 | L1: ld.d r28, p5, 0x08 | L2: ld.w r30, p3, 8
  L0: st.d r26, p2, 0x30 | L1: st.d r28, p2, 0x38 | L2: st.w r30, p2, 0x40
  L0: ld.w r31, p1+=4 | L1: ld.w r32, p5+=8 | L2: ld.w r33, p4+=4
  L0: st.w r31, p2+=4 | L1: st.w r32, p4+=4 | L2: st.w r33, p3+=4
span_end:
  B: csrr r40, faultvec
  B: csrr r41, faultperm
  B: csrr r42, flogstat
  B: csrr r43, 0x0a0
  B: csrr r44, 0x0a2
  B: csrr r45, 0x0a4
  B: halt

.org DATA
.dword 0x0123456789abcdef, 0xfedcba9876543210
.dword 0x1111222233334444, 0x5555666677778888
.dword 0x99990000aaaa0000, 0xbbbb0000cccc0000
.dword 0x0f0f0f0f1e1e1e1e, 0x2d2d2d2d3c3c3c3c
.dword 0x4b4b4b4b5a5a5a5a, 0x6969696978787878
.dword 0x8787878796969696, 0xa5a5a5a5b4b4b4b4
