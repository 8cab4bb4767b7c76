.equ WORD, 0x2a000
.equ OUT, 0x20000

; A DMA write of WORD comes one cycle later in each pass (the testbench
; counts from the commit of the first bundle of the pass), so that over the
; passes it lands before, with and after the bank read of the load.
  L0: pseti p1, WORD | L1: pseti p6, OUT

  B: loop0 pass_end, 40
pass:
{ A0: add r10, r10, 0x11 o0>A1 | A1: add r10, r10, 0x11 d0>A0 }
{ A0: add r30, r33, 3 o1>A1 | A1: add r30, r33, 3 d1>A0 }
{ A2: add r31, r30, 4 o2>A3 | A3: add r31, r30, 4 d2>A2 }
{ A0: add r32, r31, 5 o3>A1 | A1: add r32, r31, 5 d3>A0 }
{ A2: add r33, r32, 6 o4>A3 | A3: add r33, r32, 6 d4>A2 }
{ A0: add r30, r33, 7 o5>A1 | A1: add r30, r33, 7 d5>A0 }
{ A2: add r31, r30, 8 o6>A3 | A3: add r31, r30, 8 d6>A2 }
{ A0: add r32, r31, 9 o7>A1 | A1: add r32, r31, 9 d7>A0 }
{ A2: add r33, r32, 10 o8>A3 | A3: add r33, r32, 10 d8>A2 }
{ A0: add r30, r33, 11 o9>A1 | A1: add r30, r33, 11 d9>A0 }
load:
  L0: ld.d r20, p1, 0
{ A0: add r30, r33, 3 o10>A1 | A1: add r30, r33, 3 d10>A0 }
{ A2: add r31, r30, 4 o11>A3 | A3: add r31, r30, 4 d11>A2 }
{ A0: add r32, r31, 5 o12>A1 | A1: add r32, r31, 5 d12>A0 }
  L0: st.d r20, p6+=8
{ A0: add r30, r33, 3 o2>A1 | A1: add r30, r33, 3 d2>A0 }
{ A2: add r31, r30, 4 o3>A3 | A3: add r31, r30, 4 d3>A2 }
{ A0: add r32, r31, 5 o4>A1 | A1: add r32, r31, 5 d4>A0 }
{ A2: add r33, r32, 6 o5>A3 | A3: add r33, r32, 6 d5>A2 }
{ A0: add r30, r33, 7 o6>A1 | A1: add r30, r33, 7 d6>A0 }
{ A2: add r31, r30, 8 o7>A3 | A3: add r31, r30, 8 d7>A2 }
{ A0: add r32, r31, 9 o8>A1 | A1: add r32, r31, 9 d8>A0 }
{ A2: add r33, r32, 10 o9>A3 | A3: add r33, r32, 10 d9>A2 }
{ A0: add r30, r33, 11 o10>A1 | A1: add r30, r33, 11 d10>A0 }
{ A2: add r31, r30, 12 o11>A3 | A3: add r31, r30, 12 d11>A2 }
{ A0: add r32, r31, 13 o12>A1 | A1: add r32, r31, 13 d12>A0 }
{ A2: add r33, r32, 14 o13>A3 | A3: add r33, r32, 14 d13>A2 }
pass_end:
{ A2: xor r11, r11, r20 o13>A3 | A3: xor r11, r11, r20 d13>A2 }

  L0: st.w r10, p6, 0 | L1: st.w r11, p6, 4
  B: halt
