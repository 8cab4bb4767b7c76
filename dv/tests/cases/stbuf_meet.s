.equ WORD, 0x2b000
.equ OUT, 0x20000

; Each pass stores to the low word of WORD. The testbench counts from the
; first bundle of the pass, so its DMA or debug access reaches the bank of
; WORD from a few cycles before the commit of the store to a few cycles
; after it. The loads behind the store use bank 1 in the first 40 passes and
; the bank of WORD in the last 40, so that the bank is free in the commit
; cycle in one half and busy in the other. The pass loads WORD back well
; after the access is done.
  L0: pseti p1, WORD | L1: pseti p2, WORD + 0x48
  L0: pseti p3, WORD + 0x88 | L1: pseti p6, OUT

  B: loop0 half_end, 2
  B: loop1 pass_end, 40
lead:
{ A0: add r30, r33, 3 o0>A1 | A1: add r30, r33, 3 d0>A0 }
{ A2: add r31, r30, 4 o1>A3 | A3: add r31, r30, 4 d1>A2 }
{ A0: add r32, r31, 5 o2>A1 | A1: add r32, r31, 5 d2>A0 }
{ A2: add r33, r32, 6 o3>A3 | A3: add r33, r32, 6 d3>A2 }
{ A0: add r30, r33, 7 o4>A1 | A1: add r30, r33, 7 d4>A0 }
{ A2: add r31, r30, 8 o5>A3 | A3: add r31, r30, 8 d5>A2 }
{ A0: add r32, r31, 9 o6>A1 | A1: add r32, r31, 9 d6>A0 }
{ A2: add r33, r32, 10 o7>A3 | A3: add r33, r32, 10 d7>A2 }
store:
  L0: st.w r10, p1, 0
  L0: ld.d r20, p2, 0 | L1: ld.d r22, p3, 64
  L0: ld.d r24, p3, 64 | L1: ld.d r26, p2, 128
  L0: ld.d r20, p2, 128 | L1: ld.d r22, p3, 0
  L0: ld.d r24, p3, 0 | L1: ld.d r26, p2, 64
  L0: ld.d r20, p2, 64 | L1: ld.d r22, p3, 128
  L0: ld.d r24, p3, 128 | L1: ld.d r26, p2, 0
{ A0: add r30, r33, 11 o8>A1 | A1: add r30, r33, 11 d8>A0 }
{ A2: add r31, r30, 12 o9>A3 | A3: add r31, r30, 12 d9>A2 }
{ A0: add r32, r31, 13 o10>A1 | A1: add r32, r31, 13 d10>A0 }
{ A2: add r33, r32, 14 o11>A3 | A3: add r33, r32, 14 d11>A2 }
{ A0: add r30, r33, 15 o12>A1 | A1: add r30, r33, 15 d12>A0 }
{ A2: add r31, r30, 16 o13>A3 | A3: add r31, r30, 16 d13>A2 }
{ A0: add r32, r31, 17 o14>A1 | A1: add r32, r31, 17 d14>A0 }
{ A2: add r33, r32, 18 o15>A3 | A3: add r33, r32, 18 d15>A2 }
{ A0: add r30, r33, 19 o0>A1 | A1: add r30, r33, 19 d0>A0 }
{ A2: add r31, r30, 20 o1>A3 | A3: add r31, r30, 20 d1>A2 }
{ A0: add r32, r31, 21 o2>A1 | A1: add r32, r31, 21 d2>A0 }
{ A2: add r33, r32, 22 o3>A3 | A3: add r33, r32, 22 d3>A2 }
{ A0: add r30, r33, 3 o4>A1 | A1: add r30, r33, 3 d4>A0 }
{ A2: add r31, r30, 4 o5>A3 | A3: add r31, r30, 4 d5>A2 }
{ A0: add r32, r31, 5 o6>A1 | A1: add r32, r31, 5 d6>A0 }
{ A2: add r33, r32, 6 o7>A3 | A3: add r33, r32, 6 d7>A2 }
{ A0: add r30, r33, 7 o8>A1 | A1: add r30, r33, 7 d8>A0 }
{ A2: add r31, r30, 8 o9>A3 | A3: add r31, r30, 8 d9>A2 }
{ A0: add r32, r31, 9 o10>A1 | A1: add r32, r31, 9 d10>A0 }
{ A2: add r33, r32, 10 o11>A3 | A3: add r33, r32, 10 d11>A2 }
{ A0: add r30, r33, 11 o12>A1 | A1: add r30, r33, 11 d12>A0 }
{ A2: add r31, r30, 12 o13>A3 | A3: add r31, r30, 12 d13>A2 }
{ A0: add r32, r31, 13 o14>A1 | A1: add r32, r31, 13 d14>A0 }
{ A2: add r33, r32, 14 o15>A3 | A3: add r33, r32, 14 d15>A2 }
  L0: ld.d r28, p1, 0
{ A0: add r30, r33, 15 o0>A1 | A1: add r30, r33, 15 d0>A0 }
{ A2: add r31, r30, 16 o1>A3 | A3: add r31, r30, 16 d1>A2 }
{ A0: add r32, r31, 17 o2>A1 | A1: add r32, r31, 17 d2>A0 }
  L0: st.d r28, p6+=8
pass_end:
{ A0: add r10, r10, 0x1357 o5>A1 | A1: add r10, r10, 0x1357 d5>A0 }
half_end:
  L0: pseti p2, WORD + 0x40 | L1: pseti p3, WORD + 0x80

  L0: st.w r10, p6, 0 | L1: st.w r20, p6, 4
  B: halt
