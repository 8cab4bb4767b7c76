.equ OUT, 0x20000

; The testbench rewrites the immediate of the bundle at patch with a DMA
; write that starts one cycle later in each pass, while fetch streams the
; straight code in front of it. After the SYNC the new bundle must run.
  L0: pseti p6, OUT

  B: loop0 pass_end, 32
pass:
{ A2: add r11, r11, 1 o0>A3 | A3: add r11, r11, 1 d0>A2 }
{ A0: add r30, r33, 3 o1>A1 | A1: add r30, r33, 3 d1>A0 }
{ A2: add r31, r30, 4 o2>A3 | A3: add r31, r30, 4 d2>A2 }
{ A0: add r32, r31, 5 o3>A1 | A1: add r32, r31, 5 d3>A0 }
{ A2: add r33, r32, 6 o4>A3 | A3: add r33, r32, 6 d4>A2 }
{ A0: add r30, r33, 7 o5>A1 | A1: add r30, r33, 7 d5>A0 }
{ A2: add r31, r30, 8 o6>A3 | A3: add r31, r30, 8 d6>A2 }
{ A0: add r32, r31, 9 o7>A1 | A1: add r32, r31, 9 d7>A0 }
{ A2: add r33, r32, 10 o8>A3 | A3: add r33, r32, 10 d8>A2 }
{ A0: add r30, r33, 11 o9>A1 | A1: add r30, r33, 11 d9>A0 }
{ A2: add r31, r30, 12 o10>A3 | A3: add r31, r30, 12 d10>A2 }
{ A0: add r32, r31, 13 o11>A1 | A1: add r32, r31, 13 d11>A0 }
{ A2: add r33, r32, 14 o12>A3 | A3: add r33, r32, 14 d12>A2 }
{ A0: add r30, r33, 15 o13>A1 | A1: add r30, r33, 15 d13>A0 }
{ A2: add r31, r30, 16 o14>A3 | A3: add r31, r30, 16 d14>A2 }
{ A0: add r32, r31, 17 o15>A1 | A1: add r32, r31, 17 d15>A0 }
{ A2: add r33, r32, 18 o0>A3 | A3: add r33, r32, 18 d0>A2 }
{ A0: add r30, r33, 19 o1>A1 | A1: add r30, r33, 19 d1>A0 }
{ A2: add r31, r30, 20 o2>A3 | A3: add r31, r30, 20 d2>A2 }
{ A0: add r32, r31, 21 o3>A1 | A1: add r32, r31, 21 d3>A0 }
{ A2: add r33, r32, 22 o4>A3 | A3: add r33, r32, 22 d4>A2 }
{ A0: add r30, r33, 23 o5>A1 | A1: add r30, r33, 23 d5>A0 }
{ A2: add r31, r30, 24 o6>A3 | A3: add r31, r30, 24 d6>A2 }
{ A0: add r32, r31, 25 o7>A1 | A1: add r32, r31, 25 d7>A0 }
{ A2: add r33, r32, 26 o8>A3 | A3: add r33, r32, 26 d8>A2 }
{ A0: add r30, r33, 27 o9>A1 | A1: add r30, r33, 27 d9>A0 }
{ A2: add r31, r30, 28 o10>A3 | A3: add r31, r30, 28 d10>A2 }
{ A0: add r32, r31, 29 o11>A1 | A1: add r32, r31, 29 d11>A0 }
{ A2: add r33, r32, 30 o12>A3 | A3: add r33, r32, 30 d12>A2 }
{ A0: add r30, r33, 31 o13>A1 | A1: add r30, r33, 31 d13>A0 }
{ A2: add r31, r30, 32 o14>A3 | A3: add r31, r30, 32 d14>A2 }
{ A0: add r32, r31, 33 o15>A1 | A1: add r32, r31, 33 d15>A0 }
{ A2: add r33, r32, 34 o0>A3 | A3: add r33, r32, 34 d0>A2 }
{ A0: add r30, r33, 35 o1>A1 | A1: add r30, r33, 35 d1>A0 }
{ A2: add r31, r30, 36 o2>A3 | A3: add r31, r30, 36 d2>A2 }
{ A0: add r32, r31, 37 o3>A1 | A1: add r32, r31, 37 d3>A0 }
{ A2: add r33, r32, 38 o4>A3 | A3: add r33, r32, 38 d4>A2 }
{ A0: add r30, r33, 39 o5>A1 | A1: add r30, r33, 39 d5>A0 }
{ A2: add r31, r30, 40 o6>A3 | A3: add r31, r30, 40 d6>A2 }
{ A0: add r32, r31, 41 o7>A1 | A1: add r32, r31, 41 d7>A0 }
{ A2: add r33, r32, 42 o8>A3 | A3: add r33, r32, 42 d8>A2 }
{ A0: add r30, r33, 43 o9>A1 | A1: add r30, r33, 43 d9>A0 }
{ A2: add r31, r30, 44 o10>A3 | A3: add r31, r30, 44 d10>A2 }
{ A0: add r32, r31, 45 o11>A1 | A1: add r32, r31, 45 d11>A0 }
{ A2: add r33, r32, 46 o12>A3 | A3: add r33, r32, 46 d12>A2 }
{ A0: add r30, r33, 47 o13>A1 | A1: add r30, r33, 47 d13>A0 }
{ A2: add r31, r30, 48 o14>A3 | A3: add r31, r30, 48 d14>A2 }
{ A0: add r32, r31, 49 o15>A1 | A1: add r32, r31, 49 d15>A0 }
{ A2: add r33, r32, 50 o0>A3 | A3: add r33, r32, 50 d0>A2 }
{ A0: add r30, r33, 51 o1>A1 | A1: add r30, r33, 51 d1>A0 }
{ A2: add r31, r30, 52 o2>A3 | A3: add r31, r30, 52 d2>A2 }
{ A0: add r32, r31, 53 o3>A1 | A1: add r32, r31, 53 d3>A0 }
{ A2: add r33, r32, 54 o4>A3 | A3: add r33, r32, 54 d4>A2 }
sync:
  B: sync
patch:
{ A0: add r20, r0, 0x55 o2>A1 | A1: add r20, r0, 0x55 d2>A0 }
  L0: st.w r20, p6+=4
pass_end:
{ A2: add r21, r21, r20 o3>A3 | A3: add r21, r21, r20 d3>A2 }

  L0: st.w r21, p6, 0 | L1: st.w r11, p6, 4
  B: halt
