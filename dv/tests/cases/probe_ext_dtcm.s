.equ OUT, 0x20000
.equ DATA, 0x22000
.equ EXT, 0x80000000

; SETUP
  L0: pseti p2, DATA | L1: pseti b2, DATA
  L0: pseti l2, 256 | L1: pseti m2, 8
  L0: pseti p4, EXT | L1: pseti b4, EXT
  L0: pseti l4, 256 | L1: pseti p1, DATA+0x1000
  L0: pseti m5, 0x248 | L1: pseti p7, OUT

; EXTERNAL LOAD FOLLOWED BY A DTCM LOAD, IN A TWO-BUNDLE BODY
  B: loop0 body_end, 4
  L0: ld.b r21, p2+=8 circ | L1: ld.d r16, p4+=8 circ
body_end:
  L0: st.w r23, p2+=m2 circ | L1: ld.hu r6, p1+m5
  L0: st.w r6, p7+=4

; SAME WITHOUT THE LOOP
  L0: ld.d r18, p4+=8 circ
  L1: ld.hu r7, p1+m5
  L0: st.w r7, p7+=4
  L0: ld.b r22, p2+=8 circ | L1: ld.d r16, p4+=8 circ
  L1: ld.w r8, p1, 0x100
  L0: st.w r8, p7+=4
  B: halt

.org DATA
.dword 0x0102030405060708, 0x1112131415161718
.org DATA+0x1000
.dword 0x2122232425262728
.org DATA+0x1100
.dword 0x3132333435363738
.org DATA+0x1248
.dword 0x990ac63d653ed67c
.org EXT
.dword 0x4142434445464748, 0x5152535455565758, 0x6162636465666768, 0x7172737475767778
