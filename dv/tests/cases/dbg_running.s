.equ DATA, 0x22000

; A LOOP THAT RUNS WHILE THE SCRIPT WRITES BREAKPOINTS AND WATCHPOINTS
; Loads walk up from DATA and stores from DATA + 0x800, one word a pass.
  L0: pseti p0, DATA | L1: pseti p1, DATA+0x800
  B: loop0 body_last, 300
body_first:
{ A0: add r1, r1, 3 o1>A1 | A1: add r1, r1, 3 d1>A0 }
body_load:
  L0: ld.w r2, p0+=4 | L1: st.w r1, p1+=4
body_last:
{ A2: xor r4, r4, r2 o2>A3 | A3: xor r4, r4, r2 d2>A2 }
  L0: st.w r1, p0, 0 | L1: st.w r4, p1, 0
  B: halt
