.equ BANK0, 0x23000
.equ OUT, 0x20000
.equ EXTERNAL, 0x80000000

; Narrow stores on both slots into one bank, which need a read-modify-write
; each, fill the store buffer. Some bundles add a load of the same bank and
; an external store, which waits for the buffer to drain.
  L0: pseti p0, BANK0 | L1: pseti p1, BANK0+0x800
  L0: pseti p2, BANK0+0x1000 | L1: pseti p7, OUT
  L0: pseti p3, EXTERNAL
{ A0: add r2, r0, 0x11 o0>A1 | A1: add r2, r0, 0x11 d0>A0 | A2: add r3, r0, 0x2200 o1>A3 | A3: add r3, r0, 0x2200 d1>A2 }
  B: loop0 st_last, 200
st_first:
  L0: st.b r2, p0+=64 | L1: st.b r3, p1+=64
  L0: st.h r2, p0+=64 | L1: st.h r3, p1+=64
  L0: st.b r3, p0+=64 | L1: st.h r2, p1+=64
{ L0: ld.w r10, p2+=64 | L1: st.b r2, p1+=64 | A0: add r2, r2, 1 o2>A1 | A1: add r2, r2, 1 d2>A0 }
  L0: st.h r3, p0+=64 | L1: st.b r10, p1+=64
st_last:
  L0: st.w r10, p3+=8
  L0: st.w r2, p7+=4 | L1: st.w r10, p7, 4
last:
  B: halt
