.equ OUT, 0x20100
.equ DATA, 0x21000
.equ VOTECFG_RUN4, 0x40c08

; SETUP
; Each slot walks its own bank by 4 bytes a pass, so bit 4 of every address
; is set in four passes of eight. A hold of bit 4 of one generator
; mismatches in those passes and agrees in the others. The clear run is
; four compares, and the leak is off.
  L0: pseti p1, DATA | L1: pseti p2, DATA + 0x48 | L2: pseti p3, DATA + 0x90
  L0: pseti p4, OUT | L1: pseti p5, OUT + 0x48 | L2: pseti p6, OUT + 0x90
  L0: pseti m7, VOTECFG_RUN4 | L1: pseti m6, 1 | L2: pseti m5, handler
  L0: pget r1, m7 | L1: pget r2, m6 | L2: pget r63, m5
  B: csrw votecfg, r1
  B: csrw leakperiod, r0
  B: csrw tvec, r63

; PASSES
  B: loop0 pass_end, 24
pass:
  L0: ld.w r10, p1+=4 | L1: ld.w r11, p2+=4 | L2: ld.w r12, p3+=4
  B: csrr r20, faultvec
  B: csrr r21, faultperm
{ A0: add r13, r10, r11 o0>A1 | A1: add r13, r10, r11 d0>A0 }
{ A2: xor r14, r13, r12 o1>A3 | A3: xor r14, r13, r12 d1>A2 }
pass_end:
  L0: st.w r20, p4+=4 | L1: st.w r21, p5+=4 | L2: st.w r14, p6+=4

; TIMED SPAN
; Every address here has bit 4 set, so a generator held at zero there would
; mismatch in every access unless it is marked.
  L0: pseti p1, DATA + 0x10 | L1: pseti p2, DATA + 0x58 | L2: pseti p3, DATA + 0xb0
  L0: pseti p4, OUT + 0x110 | L1: pseti p5, OUT + 0x158 | L2: pseti p6, OUT + 0x1b0
span_start:
  L0: ld.w r22, p1+=32 | L1: ld.w r23, p2+=32 | L2: ld.w r24, p3+=32
  L0: ld.w r25, p1+=32 | L1: ld.h r26, p2+=32 | L2: ld.b r27, p3+=32
  L0: ld.d r28, p1, 0 | L1: ld.w r30, p2+=32 | L2: ld.hu r31, p3+=32
  L0: st.w r22, p4+=32 | L1: st.w r23, p5+=32 | L2: st.w r24, p6+=32
  L0: st.h r25, p4+=32 | L1: st.b r26, p5+=32 | L2: st.w r27, p6+=32
  L0: st.d r28, p4, 0 | L1: st.w r30, p5+=32 | L2: st.w r31, p6+=32
span_end:
  B: bnop

; VOTE STATE
  B: csrr r32, faultvec
  B: csrr r33, faultperm
  B: csrr r34, 0x025
  B: csrr r35, 0x026
  B: csrr r36, 0x027
  B: csrr r37, 0x0a0
  B: csrr r38, 0x0a1
  B: csrr r39, 0x0a2
  B: csrr r40, 0x0a3
  B: csrr r41, 0x0a4
  B: csrr r42, 0x0a5
  B: csrr r43, flogstat

; FIRST TWO LOG RECORDS
  B: csrw flogsel, r0
  B: csrr r44, flogword0
  B: csrr r45, flogword1
  B: csrr r46, flogword2
  B: csrr r47, flogword3
  B: csrr r48, flogword4
  B: csrr r49, flogword5
  B: csrr r50, 0x068
  B: csrr r51, 0x069
  B: csrr r52, 0x06a
  B: csrw flogsel, r2
  B: csrr r53, flogword2
  B: csrr r54, flogword3
  B: csrr r55, flogword4
  B: csrr r56, flogword5
  B: csrr r57, 0x068
  B: csrr r58, 0x069
  B: csrr r59, 0x06a
  L0: pseti p7, OUT + 0x400
  L0: st.d r32, p7, 0 | L1: st.d r34, p7, 8 | L2: st.d r36, p7, 16
  L0: st.d r38, p7, 24 | L1: st.d r40, p7, 32 | L2: st.d r42, p7, 40
  B: halt

; HANDLER
; A trap stops the program with its cause, code and EPC in registers.
.align 32
handler:
  B: csrr r60, cause
  B: csrr r61, mcause
  B: csrr r62, epc
  B: csrr r63, tval
  B: csrr r59, faultvec
  B: halt

.org DATA
  .dword 0xf2a74de452e6b438, 0x6513270e269e0d37, 0x0c5c7fd0a6a3a450, 0xd23f0824128b2f33
  .dword 0x1818e811892f902b, 0x9531985d5d9dc9f8, 0xe8e25d940ed90475, 0x36f675cc81e74ef5
  .dword 0x1600a35a099950d8, 0x6b0d549b6f03675a, 0x3d9c172411e20b8f, 0x8d116ece1738f7d9
  .dword 0x0f21ddb66cad4a26, 0x90c192cfd3ac94af, 0xf28c105d1fb17c23, 0xa170b33839263059
  .dword 0x953f48f1a09f76b5, 0x0fd630f1f29d0da9, 0x95e60af593bd04cf, 0x0cb1e29c658cda14
  .dword 0x3898d190f9ebdacc, 0x8e81973e0becd7b0, 0x2217beaddbc496cb, 0x6b4cb2424a23d596
  .dword 0x8a6a63ec24ede6a4, 0x922766581e27a1c0, 0x8f6d05584ef8aa38, 0xae97ba94d0eda82f
  .dword 0x1a61dbe22e44158b, 0x923a736994e3bf91, 0x301850c5a38fd547, 0x18f135d25f557203
  .dword 0xb64ce4228c38fb29, 0x907a70c31012f037, 0x9e7769b10f4205b4, 0x7f15052434b9b5df
  .dword 0x881ed162ae2eb154, 0xc6f877186d76b07e, 0x7731af10506bf2ef, 0xec66a78795e761d1
  .dword 0x5c90a9587403e430, 0x3f98e2774cbd87ad, 0x2e05319acb5c7427, 0xc7a2ea20b2f14c94
  .dword 0x14f4733f3e7d1bfb, 0x4cdd2055930d6eaf, 0x7ebff20686734721, 0x57ee05cde00902c7
