; Bundles that tb_header runs from the debug unit. Each case ends in a HALT,
; and every trap goes to handler, which halts as well.

.org 0x100
handler:
  B: halt

; SCHEDULE VIOLATIONS
; Each case opens its own TRF entry, so that an entry left open by an earlier
; case is never named again.
sched_reg:
  A0: add r10, r0, 1 o0>A1
{ A2: add r11, r10, r0 o1>A3 | A3: add r11, r10, r0 d1>A2 }
  B: halt

sched_acc:
  A0: accw a2, r0 zero o2>A1
{ A2: accr r12, a2 o3>A3 | A3: accr r12, a2 d3>A2 }
  B: halt

sched_trf:
  A0: add r13, r0, 1 o4>A1
  A0: add r14, r0, 2 o4>A1
  B: halt

; BREAKPOINTS
bp_start:
  L0: lnop
bp_target:
  L0: lnop
  B: halt

; WATCHPOINTS, P2 SET OVER APB
wp_start:
  L0: lnop
wp_load:
  L0: ld.w r5, p2, 0
wp_store:
  L0: st.w r5, p2, 8
  B: halt

; MACHINE CHECK, WITH BOTH MEMBERS MARKED FROM THE TESTBENCH
mc_start:
{ A0: add r20, r0, 1 o6>A1 | A1: add r20, r0, 1 d6>A0 }
  B: halt
