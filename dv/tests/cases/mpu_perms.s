.equ DATA, 0x22000
.equ LOG, 0x20000
.equ MPUBASE0, 0x080
.equ MPULIMIT0, 0x081
.equ MPUCFG0, 0x082
.equ MPUCTL, 0x083
.equ MPUBASE6, 0x098
.equ MPULIMIT6, 0x099
.equ MPUCFG6, 0x09a
.equ MPUBASE7, 0x09c
.equ MPULIMIT7, 0x09d
.equ MPUCFG7, 0x09e
.equ XCODE, 0x2000

; REGIONS
; Region 0 lets both modes run and read the harness in ITCM 0 to 0x1fff.
; Regions 6 (the code at XCODE) and 7 (the data at DATA) get the
; permissions under test. Everything else keeps the defaults: all for
; supervisor, nothing for user.
  L0: pseti p2, DATA | L1: pseti p6, LOG
  L0: pseti m7, 0x1fe0 | L1: pseti m6, DATA
  L0: pget r40, m7 | L1: pget r41, m6
{ A0: add r42, r0, 0xd5 o0>A1 | A1: add r42, r0, 0xd5 d0>A0
  A2: add r43, r0, XCODE o1>A3 | A3: add r43, r0, XCODE d1>A2 }
{ A0: add r59, r0, handler o2>A1 | A1: add r59, r0, handler d2>A0
  A2: add r56, r0, 1 o3>A3 | A3: add r56, r0, 1 d3>A2 }
{ A0: add r57, r0, pass_user o4>A1 | A1: add r57, r0, pass_user d4>A0
  A2: add r58, r0, user_csr o5>A3 | A3: add r58, r0, user_csr d5>A2 }
  B: csrw tvec, r59
  B: csrw MPULIMIT0, r40
  B: csrw MPUCFG0, r42
  B: csrw MPUBASE6, r43
  B: csrw MPULIMIT6, r43
  B: csrw MPUBASE7, r41
  B: csrw MPULIMIT7, r41
  B: csrw MPUCTL, r56

; FIELD WIDTHS: ALL ONES WRITTEN TO REGION 5 AND MPUCTL AND READ BACK
; Region 5 then covers only the top granule.
{ A0: add r20, r0, -1 o10>A1 | A1: add r20, r0, -1 d10>A0 }
  B: csrw 0x094, r20
  B: csrw 0x095, r20
  B: csrw 0x096, r20
  B: csrw MPUCTL, r20
  B: csrr r21, 0x094
  B: csrr r22, 0x095
  B: csrr r23, 0x096
  B: csrr r24, MPUCTL

; EVERY PERMISSION BIT ALONE, NONE AND ALL, IN BOTH MODES
{ A0: add r28, r0, 0x80 o6>A1 | A1: add r28, r0, 0x80 d6>A0 }
  B: call r29, one_pass
{ A0: add r28, r0, 0x81 o6>A1 | A1: add r28, r0, 0x81 d6>A0 }
  B: call r29, one_pass
{ A0: add r28, r0, 0x82 o6>A1 | A1: add r28, r0, 0x82 d6>A0 }
  B: call r29, one_pass
{ A0: add r28, r0, 0x84 o6>A1 | A1: add r28, r0, 0x84 d6>A0 }
  B: call r29, one_pass
{ A0: add r28, r0, 0x90 o6>A1 | A1: add r28, r0, 0x90 d6>A0 }
  B: call r29, one_pass
{ A0: add r28, r0, 0xa0 o6>A1 | A1: add r28, r0, 0xa0 d6>A0 }
  B: call r29, one_pass
{ A0: add r28, r0, 0xc0 o6>A1 | A1: add r28, r0, 0xc0 d6>A0 }
  B: call r29, one_pass
{ A0: add r28, r0, 0xf7 o6>A1 | A1: add r28, r0, 0xf7 d6>A0 }
  B: call r29, one_pass
; The same region disabled: supervisor may do all, user nothing.
{ A0: add r28, r0, 0x77 o6>A1 | A1: add r28, r0, 0x77 d6>A0 }
  B: call r29, one_pass

; USER MODE MAY NOT TOUCH THE MPU, INTERRUPT OR FAULT CSRS
  B: csrw estatus, r0
  B: csrw epc, r58
  B: rte
user_csr:
  B: csrw MPUCFG0, r0
  B: csrw MPUCTL, r0
  B: csrr r3, MPUBASE0
  B: csrr r4, 0x070
  B: csrw 0x072, r0
  B: csrr r5, 0x07a
  B: csrr r6, 0x07c
  B: csrw faultvec, r0
  B: csrr r7, status
  B: trap 2
  B: csrr r8, MPUCFG0
  B: halt

; ONE PASS
; Supervisor, then user: a load and a store in DATA and a call into XCODE.
one_pass:
  B: csrw MPUCFG6, r28
  B: csrw MPUCFG7, r28
  L0: ld.w r1, p2, 0
  L0: st.w r28, p2, 4
  B: call r30, xcode_entry
  B: csrw estatus, r0
  B: csrw epc, r57
  B: rte
pass_user:
  L0: ld.w r2, p2, 8
  L0: st.w r28, p2, 12
  B: call r30, xcode_entry
  B: trap 1
  L0: st.w r1, p6+=8 | L1: st.w r2, p6, 4
  B: jr r29

; HANDLER
; A fetch fault returns to the caller in r30, TRAP returns in supervisor
; mode, and any other fault skips its one-syllable bundle.
.align 32
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
{ A0: sub r53, r50, 8 o7>A1 | A1: sub r53, r50, 8 d7>A0
  A2: sub r54, r50, 7 o8>A3 | A3: sub r54, r50, 7 d8>A2 }
{ A0: add r55, r51, 6 o9>A1 | A1: add r55, r51, 6 d9>A0 }
  B: br.eqz r53, fetch_fault
  B: br.eqz r54, to_supervisor
  B: csrw epc, r55
  B: rte
fetch_fault:
  B: csrw epc, r30
  B: rte
to_supervisor:
  B: csrw estatus, r56
  B: rte

.org XCODE
xcode_entry:
  B: jr r30
