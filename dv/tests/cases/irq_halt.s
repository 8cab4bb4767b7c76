.equ ACK, 0x3fff8
.equ IRQEN0, 0x070
.equ IRQPRIO0, 0x072

; Source 3 rises a set number of cycles after trigger commits, so that in
; one of the variants it reaches C with the HALT bundle. The interrupt then
; wins, and HALT runs again after RTE.
  L0: pseti p7, ACK
  L0: pseti m7, 0x4000 | L1: pseti m6, 0x8
  L0: pget r40, m7 | L1: pget r41, m6
{ A0: add r59, r0, handler o0>A1 | A1: add r59, r0, handler d0>A0
  A2: add r42, r0, 3 o1>A3 | A3: add r42, r0, 3 d1>A2 }
  B: csrw tvec, r59
  B: csrw IRQPRIO0, r40
  B: csrw IRQEN0, r41
  B: csrw status, r42
  B: loop0 warm_last, 8
warm_last:
  B: bnop
trigger:
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
halt_at:
  B: halt

.align 32
handler:
  B: csrr r50, tval
  B: csrr r51, epc
  L0: st.w r50, p7, 0
  B: rte
