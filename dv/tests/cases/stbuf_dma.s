.equ WORD, 0x2b000
.equ OUT, 0x20000

; Each pass stores to the low word of WORD and then keeps its bank busy
; with loads of two other rows, so that the store waits in the buffer. The
; DMA reads or writes WORD right after the store, half of the writes to
; bytes 4 and 5 alone, and the pass loads WORD well after the DMA is done.
  L0: pseti p1, WORD | L1: pseti p2, WORD + 0x40
  L0: pseti p3, WORD + 0x80 | L1: pseti p6, OUT

  B: loop0 pass_end, 32
store:
  L0: st.w r10, p1, 0
  L0: ld.d r20, p2, 0 | L1: ld.d r22, p3, 64
  L0: ld.d r24, p3, 64 | L1: ld.d r26, p2, 128
  L0: ld.d r20, p2, 128 | L1: ld.d r22, p3, 0
  L0: ld.d r24, p3, 0 | L1: ld.d r26, p2, 64
  L0: ld.d r20, p2, 64 | L1: ld.d r22, p3, 128
  L0: ld.d r24, p3, 128 | L1: ld.d r26, p2, 0
  L0: ld.d r20, p2, 0 | L1: ld.d r22, p3, 64
  L0: ld.d r24, p3, 64 | L1: ld.d r26, p2, 128
  L0: ld.d r20, p2, 128 | L1: ld.d r22, p3, 0
  L0: ld.d r24, p3, 0 | L1: ld.d r26, p2, 64
  L0: ld.d r20, p2, 64 | L1: ld.d r22, p3, 128
  L0: ld.d r24, p3, 128 | L1: ld.d r26, p2, 0
  L0: ld.d r20, p2, 0 | L1: ld.d r22, p3, 64
  L0: ld.d r24, p3, 64 | L1: ld.d r26, p2, 128
  L0: ld.d r20, p2, 128 | L1: ld.d r22, p3, 0
  L0: ld.d r24, p3, 0 | L1: ld.d r26, p2, 64
{ A0: add r30, r33, 3 o0>A1 | A1: add r30, r33, 3 d0>A0 }
{ A2: add r31, r30, 4 o1>A3 | A3: add r31, r30, 4 d1>A2 }
{ A0: add r32, r31, 5 o2>A1 | A1: add r32, r31, 5 d2>A0 }
{ A2: add r33, r32, 6 o3>A3 | A3: add r33, r32, 6 d3>A2 }
{ A0: add r30, r33, 7 o4>A1 | A1: add r30, r33, 7 d4>A0 }
{ A2: add r31, r30, 8 o5>A3 | A3: add r31, r30, 8 d5>A2 }
{ A0: add r32, r31, 9 o6>A1 | A1: add r32, r31, 9 d6>A0 }
{ A2: add r33, r32, 10 o7>A3 | A3: add r33, r32, 10 d7>A2 }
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
  L0: ld.d r28, p1, 0
{ A0: add r30, r33, 3 o4>A1 | A1: add r30, r33, 3 d4>A0 }
{ A2: add r31, r30, 4 o5>A3 | A3: add r31, r30, 4 d5>A2 }
{ A0: add r32, r31, 5 o6>A1 | A1: add r32, r31, 5 d6>A0 }
  L0: st.d r28, p6+=8
pass_end:
{ A0: add r10, r10, 0x1357 o5>A1 | A1: add r10, r10, 0x1357 d5>A0 }

  L0: st.w r10, p6, 0 | L1: st.w r20, p6, 4
  B: halt
