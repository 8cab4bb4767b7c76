.equ LOG, 0x20000
.equ AREA, 0x23000
.equ CODE, 0x3000
.equ MPUCTL, 0x083

; REGIONS
; 1 allows AREA to AREA+0x1f, 2 denies the next granule, 0 denies
; AREA+0x40 to +0x5f inside region 3, which allows AREA to AREA+0xff.
; Region 4 has its limit below its base and covers nothing. Region 5 denies
; execution from CODE+0x20 to CODE+0x3f.
  L0: pseti p2, AREA | L1: pseti p6, LOG
  L0: pseti m0, AREA | L1: pseti m1, AREA+0x20
  L0: pseti m2, AREA+0x40 | L1: pseti m3, AREA+0xe0
  L0: pseti m4, AREA+0x100 | L1: pseti m5, CODE+0x20
  L0: pget r40, m0 | L1: pget r41, m1
  L0: pget r42, m2 | L1: pget r43, m3
  L0: pget r44, m4 | L1: pget r45, m5
{ A0: add r46, r0, 0xb0 o0>A1 | A1: add r46, r0, 0xb0 d0>A0
  A2: add r47, r0, 0x80 o1>A3 | A3: add r47, r0, 0x80 d1>A2 }
{ A0: add r48, r0, 0xf0 o2>A1 | A1: add r48, r0, 0xf0 d2>A0
  A2: add r56, r0, 1 o3>A3 | A3: add r56, r0, 1 d3>A2 }
{ A0: add r59, r0, handler o4>A1 | A1: add r59, r0, handler d4>A0
  A2: add r27, r0, 6 o5>A3 | A3: add r27, r0, 6 d5>A2 }
  B: csrw tvec, r59
  B: csrw 0x080, r42
  B: csrw 0x081, r42
  B: csrw 0x082, r47
  B: csrw 0x084, r40
  B: csrw 0x085, r40
  B: csrw 0x086, r46
  B: csrw 0x088, r41
  B: csrw 0x089, r41
  B: csrw 0x08a, r47
  B: csrw 0x08c, r40
  B: csrw 0x08d, r43
  B: csrw 0x08e, r48
  B: csrw 0x090, r44
  B: csrw 0x091, r40
  B: csrw 0x092, r47
  B: csrw 0x094, r45
  B: csrw 0x095, r45
  B: csrw 0x096, r47
  B: csrw MPUCTL, r56

; DATA ACCESSES ON BOTH SIDES OF A REGION BOUNDARY
; Every size at the last bytes of region 1 passes and at the first bytes
; of region 2 faults.
  L0: ld.d r2, p2, 0x18
  L0: ld.d r2, p2, 0x20
  L0: st.d r2, p2, 0x18
  L0: st.d r2, p2, 0x20
  L0: ld.w r4, p2, 0x1c
  L0: ld.w r4, p2, 0x20
  L0: st.b r4, p2, 0x1f
  L0: st.b r4, p2, 0x20
  L0: st.h r4, p2, 0x1e
  L0: ld.hu r5, p2, 0x22

; THE LOWEST REGION WINS, AN EMPTY REGION COVERS NOTHING
  L0: ld.d r6, p2, 0x40
  L0: st.w r6, p2, 0x5c
  L0: ld.d r6, p2, 0x60
  L0: st.d r6, p2, 0xf8
  L0: st.d r6, p2, 0x100

; TWO SLOTS
; Both denied gives L0's address, only L1 denied gives L1's, and a
; misaligned L0 wins over a denied L1.
{ A0: add r27, r0, 12 o6>A1 | A1: add r27, r0, 12 d6>A0 }
  L0: ld.w r8, p2, 0x24 | L1: st.w r8, p2, 0x28
  L0: ld.w r8, p2, 0x10 | L1: st.w r8, p2, 0x28
  L0: ld.w r8, p2, 0x12 | L1: st.w r8, p2, 0x2c
  L0: st.w r8, p2, 0x40 | L1: ld.w r9, p2, 0x14
{ A0: add r27, r0, 6 o7>A1 | A1: add r27, r0, 6 d7>A0 }

; BUNDLES AT THE EXECUTE BOUNDARY
; A bundle that ends before region 5 runs, one that crosses into it faults
; with its own PC, one inside it faults too, and one across two allowed
; lines runs.
  B: call r30, fits
  B: call r30, crosses
  B: call r30, inside
  B: call r30, across_allowed
  L0: st.w r2, p6+=4 | L1: st.w r4, p6, 4
  B: halt

; HANDLER
; A fetch fault returns to the caller in r30, any other fault skips r27
; bytes.
.align 32
handler:
  B: csrr r50, cause
  B: csrr r51, epc
  B: csrr r52, tval
{ A0: sub r53, r50, 8 o8>A1 | A1: sub r53, r50, 8 d8>A0
  A2: add r55, r51, r27 o9>A3 | A3: add r55, r51, r27 d9>A2 }
  B: br.eqz r53, fetch_fault
  B: csrw epc, r55
  B: rte
fetch_fault:
  B: csrw epc, r30
  B: rte

.org CODE
fits:
{ A0: add r10, r10, 1 o10>A1 | A1: add r10, r10, 1 d10>A0 | B: jr r30 }
.org CODE+0x14
crosses:
{ A0: add r11, r11, 1 o11>A1 | A1: add r11, r11, 1 d11>A0 | B: jr r30 }
.org CODE+0x28
inside:
  B: jr r30
.org CODE+0x5a
across_allowed:
{ A0: add r12, r12, 1 o12>A1 | A1: add r12, r12, 1 d12>A0 | B: jr r30 }
