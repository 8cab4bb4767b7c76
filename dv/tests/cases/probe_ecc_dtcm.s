.equ OUT, 0x20000
.equ TABLE, 0x21000

; TABLE+0x00 single error, +0x08 double error, +0x14 single error, +0x20 double error
  L0: pseti p0, TABLE | L1: pseti p7, OUT
{ A0: add r2, r0, 0x5a o0>A1 | A1: add r2, r0, 0x5a d0>A0 }

; CORRECTED LOAD, ALSO RIGHT BEHIND A WAITING EXTERNAL-FREE BUNDLE
  L0: ld.w r10, p0, 0 | L1: ld.w r11, p0, 4
  L0: st.w r10, p7+=4 | L1: st.w r11, p7, 4
  L0: ld.w r0, p7+=4

; WORD STORE OVER A DOUBLE ERROR, THEN A LOAD FROM MEMORY AND ONE FROM THE BUFFER
  L0: st.w r2, p0, 8
  L0: ld.w r12, p0, 8
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r13, p0, 8
  L0: st.w r12, p7+=4 | L1: st.w r13, p7, 4
  L0: ld.w r0, p7+=4

; BYTE STORE MERGED INTO A WORD WITH A SINGLE ERROR
  L0: st.b r2, p0, 0x15
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  B: bnop
  L0: ld.w r14, p0, 0x14
  L0: st.w r14, p7+=4

; LOAD OF THE CLEAN HALF NEXT TO A DOUBLE ERROR
  L0: ld.w r15, p0, 0x24 | L1: ld.h r16, p0, 0x26
  L0: st.w r15, p7+=4 | L1: st.w r16, p7, 4
  L0: ld.w r0, p7+=4
  B: halt

.org TABLE
.word 0x11111111, 0x22222222, 0x33333333, 0x44444444, 0x55555555, 0x66666666, 0x77777777, 0x88888888
.word 0x99999999, 0xaaaaaaaa
