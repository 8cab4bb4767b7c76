.equ AREA, 0x26000

; TWO STORES IN EVERY BUNDLE
; L0 and L1 write different doublewords, so two entries enter the store
; buffer per cycle while one drains, and the buffer stays full.
  L0: pseti p0, AREA | L1: pseti p1, AREA + 8
  L0: pseti m0, 16 | L1: pseti m1, 16
  B: loop0 body_end, 600
body_end:
{ A0: add r2, r2, 0x101 o0>A1 | A1: add r2, r2, 0x101 d0>A0
  L0: st.w r2, p0+=m0 | L1: st.w r2, p1+=m1 }
  B: halt
