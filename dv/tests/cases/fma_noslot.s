.equ LOG, 0x20000
.equ OUT, 0x20100
.equ TABLE, 0x21000

; SETUP
; FAULTVEC marks the FMA of A2, so a pair of A0 and A1 has no third slot
; (A3 has no FMA) and both members execute again.
  L0: pseti p0, TABLE | L1: pseti p6, LOG
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.w r59, p0, 16 | L1: pseti p7, OUT
  B: csrw tvec, r59
  L0: ld.w r58, p0, 20 | L1: ld.w r30, p0, 24
  B: csrw faultvec, r58

; CSRW discards the bundles behind it, and the slots still compute on the
; operands those bundles left in R, so the flip target stays clear of them.
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop

pair:
{ A0: fmadd r10, r2, r3, r4 rdn o0>A1 | A1: fmadd r10, r2, r3, r4 rdn d0>A0 }
{ A1: fmul r11, r10, r5 o1>A2 | A2: fmul r11, r10, r5 d1>A1 }
{ A0: xor r20, r10, r30 o0>A3 | A3: xor r20, r10, r30 d0>A0 }
  B: br.nez r20, wrong
  L0: st.d r10, p7, 0 | B: csrr r12, flags
  L0: st.w r12, p7, 8

; VOTE STATE
  B: csrr r40, 0x020
  B: csrr r41, 0x021
  B: csrr r42, 0x02c
  B: csrr r43, 0x028
  B: csrr r44, 0x053
  B: csrr r45, 0x057
  L0: st.d r40, p7, 16 | L1: st.d r42, p7, 24
  L0: st.d r44, p7, 32 | B: csrw 0x02d, r0
  B: csrr r50, 0x061
  B: csrr r51, 0x062
  B: csrr r52, 0x063
  B: csrr r53, 0x064
  B: csrr r54, 0x065
  B: csrr r55, 0x066
  B: csrr r56, 0x067
  L0: st.d r50, p7, 40 | L1: st.d r52, p7, 48
  L0: st.d r54, p7, 56 | L1: st.w r56, p7, 64
  B: halt

wrong:
  B: trap 0xbad

; MACHINE-CHECK HANDLER
; Logs the trap and the vote record, using only the B and load-store slots.
handler:
  B: csrr r50, cause
  B: csrr r51, mcause
  B: csrr r52, epc
  B: csrr r53, tval
  L0: st.d r50, p6, 0 | L1: st.d r52, p6, 8
  B: csrr r40, 0x020
  B: csrr r42, 0x02c
  B: csrw 0x02d, r0
  B: csrr r43, 0x062
  L0: st.d r40, p6, 16 | L1: st.d r42, p6, 24
  B: halt

.org TABLE
.word 0x3fa00000, 0xc0600000
.word 0x3dcccccd, 0x7149f2ca
.word handler, 0x800
.word 0xc088cccd
