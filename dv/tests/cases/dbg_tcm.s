.equ TABLE, 0x21000
.equ WORK, 0x24000
.equ PEEK, 0x24800
.equ POKE, 0x24a00
.equ OUT, 0x20100
.equ ERRORS, 0x26100
.equ PATCH, 0x1000

; SETUP
  L0: pseti p0, TABLE | L1: pseti p7, OUT
  L0: ld.d r2, p0, 0 | L1: ld.d r4, p0, 8
  L0: ld.d r10, p0, 16 | L1: pseti p1, WORK
  L0: pseti b1, WORK | L1: pseti l1, 0x400
  L0: pseti p4, WORK + 0x400 | L1: pseti b4, WORK + 0x400
  L0: pseti l4, 0x400 | L1: pseti p2, WORK
  L0: pseti p5, PEEK | L1: pseti p6, POKE
{ A0: add r50, r0, 0 o0>A1 | A1: add r50, r0, 0 d0>A0 }
first_halt:
  B: halt

; LOADS AND STORES ON EVERY BANK
; The debug window works beside this loop, with DMA bursts on the same banks.
  B: loop0 churn_end, 1500
  L0: ld.d r20, p1+=8 circ | L1: st.d r2, p4+=8 circ
churn_end:
  L0: st.d r20, p4+=8 circ | L1: ld.d r22, p1+=8 circ
  L0: st.d r20, p7, 0 | L1: st.d r22, p7, 8
sync_peek:
  B: halt

; STORES READ BACK RIGHT AFTER THEIR COMMIT
; Loads of other rows of the same bank keep the store waiting in the buffer.
; They follow the store by up to ten bundles, because the loads of the next
; four bundles have read the bank before the store enters the buffer.
peek_word:
  L0: st.w r10, p5, 0
  L0: ld.d r20, p2, 64 | L1: ld.d r22, p2, 128
  L0: ld.d r24, p2, 192 | L1: ld.d r26, p2, 256
  L0: ld.d r28, p2, 320 | L1: ld.d r20, p2, 384
  L0: ld.d r22, p2, 448 | L1: ld.d r24, p2, 512
  L0: ld.d r26, p2, 576 | L1: ld.d r28, p2, 640
  L0: ld.d r20, p2, 704 | L1: ld.d r22, p2, 768
  L0: ld.d r24, p2, 832 | L1: ld.d r26, p2, 896
  L0: ld.d r28, p2, 960 | L1: ld.d r20, p2, 1024
  L0: ld.d r22, p2, 1088 | L1: ld.d r24, p2, 1152
  L0: ld.d r26, p2, 1216 | L1: ld.d r28, p2, 1280
  B: loop0 peek_word_end, 300
peek_word_end:
  L0: lnop
peek_double:
  L0: st.d r10, p5, 8
  L0: ld.d r20, p2, 72 | L1: ld.d r22, p2, 136
  L0: ld.d r24, p2, 200 | L1: ld.d r26, p2, 264
  L0: ld.d r28, p2, 328 | L1: ld.d r20, p2, 392
  L0: ld.d r22, p2, 456 | L1: ld.d r24, p2, 520
  L0: ld.d r26, p2, 584 | L1: ld.d r28, p2, 648
  L0: ld.d r20, p2, 712 | L1: ld.d r22, p2, 776
  L0: ld.d r24, p2, 840 | L1: ld.d r26, p2, 904
  L0: ld.d r28, p2, 968 | L1: ld.d r20, p2, 1032
  L0: ld.d r22, p2, 1096 | L1: ld.d r24, p2, 1160
  L0: ld.d r26, p2, 1224 | L1: ld.d r28, p2, 1288
  B: loop0 peek_double_end, 300
peek_double_end:
  L0: lnop
peek_byte:
  L0: st.b r11, p5, 17
  L0: ld.d r20, p2, 80 | L1: ld.d r22, p2, 144
  L0: ld.d r24, p2, 208 | L1: ld.d r26, p2, 272
  L0: ld.d r28, p2, 336 | L1: ld.d r20, p2, 400
  L0: ld.d r22, p2, 464 | L1: ld.d r24, p2, 528
  L0: ld.d r26, p2, 592 | L1: ld.d r28, p2, 656
  L0: ld.d r20, p2, 720 | L1: ld.d r22, p2, 784
  L0: ld.d r24, p2, 848 | L1: ld.d r26, p2, 912
  L0: ld.d r28, p2, 976 | L1: ld.d r20, p2, 1040
  L0: ld.d r22, p2, 1104 | L1: ld.d r24, p2, 1168
  L0: ld.d r26, p2, 1232 | L1: ld.d r28, p2, 1296
  B: loop0 peek_byte_end, 300
peek_byte_end:
  L0: lnop

; STORES WITH A DEBUG WRITE ON TOP
poke_word:
  L0: st.w r11, p6, 0
  L0: ld.d r20, p2, 64 | L1: ld.d r22, p2, 128
  L0: ld.d r24, p2, 192 | L1: ld.d r26, p2, 256
  L0: ld.d r28, p2, 320 | L1: ld.d r20, p2, 384
  L0: ld.d r22, p2, 448 | L1: ld.d r24, p2, 512
  L0: ld.d r26, p2, 576 | L1: ld.d r28, p2, 640
  L0: ld.d r20, p2, 704 | L1: ld.d r22, p2, 768
  L0: ld.d r24, p2, 832 | L1: ld.d r26, p2, 896
  L0: ld.d r28, p2, 960 | L1: ld.d r20, p2, 1024
  L0: ld.d r22, p2, 1088 | L1: ld.d r24, p2, 1152
  L0: ld.d r26, p2, 1216 | L1: ld.d r28, p2, 1280
  B: loop0 poke_word_end, 300
poke_word_end:
  L0: lnop
poke_half:
  L0: st.h r11, p6, 8
  L0: ld.d r20, p2, 72 | L1: ld.d r22, p2, 136
  L0: ld.d r24, p2, 200 | L1: ld.d r26, p2, 264
  L0: ld.d r28, p2, 328 | L1: ld.d r20, p2, 392
  L0: ld.d r22, p2, 456 | L1: ld.d r24, p2, 520
  L0: ld.d r26, p2, 584 | L1: ld.d r28, p2, 648
  L0: ld.d r20, p2, 712 | L1: ld.d r22, p2, 776
  L0: ld.d r24, p2, 840 | L1: ld.d r26, p2, 904
  L0: ld.d r28, p2, 968 | L1: ld.d r20, p2, 1032
  L0: ld.d r22, p2, 1096 | L1: ld.d r24, p2, 1160
  L0: ld.d r26, p2, 1224 | L1: ld.d r28, p2, 1288
  B: loop0 poke_half_end, 300
poke_half_end:
  L0: lnop
poke_other_half:
  L0: st.b r11, p6, 21
  L0: ld.d r20, p2, 80 | L1: ld.d r22, p2, 144
  L0: ld.d r24, p2, 208 | L1: ld.d r26, p2, 272
  L0: ld.d r28, p2, 336 | L1: ld.d r20, p2, 400
  L0: ld.d r22, p2, 464 | L1: ld.d r24, p2, 528
  L0: ld.d r26, p2, 592 | L1: ld.d r28, p2, 656
  L0: ld.d r20, p2, 720 | L1: ld.d r22, p2, 784
  L0: ld.d r24, p2, 848 | L1: ld.d r26, p2, 912
  L0: ld.d r28, p2, 976 | L1: ld.d r20, p2, 1040
  L0: ld.d r22, p2, 1104 | L1: ld.d r24, p2, 1168
  L0: ld.d r26, p2, 1232 | L1: ld.d r28, p2, 1296
  B: loop0 poke_other_half_end, 300
poke_other_half_end:
  L0: lnop
  L0: ld.d r30, p6, 0 | L1: ld.d r32, p6, 8
  L0: ld.d r34, p6, 16 | L1: ld.d r36, p5, 0
  L0: st.d r30, p7, 16 | L1: st.d r32, p7, 24
  L0: st.d r34, p7, 32 | L1: st.d r36, p7, 40

; ITCM CODE WRITTEN WHILE RUNNING, SEEN AFTER SYNC
  B: call r49, patch
  B: call r49, patch
patch_wait:
  B: loop0 patch_wait_end, 400
patch_wait_end:
  L0: lnop
  B: sync
  B: call r49, patch
  B: call r49, patch
  L0: st.d r50, p7, 48
  B: halt

.org PATCH
patch:
{ A0: add r50, r50, 1 o0>A1 | A1: add r50, r50, 1 d0>A0 }
  B: jr r49

.org TABLE
.word 0x12345678, 0x0badf00d
.word 0x5a5a0f0f, 0x00f1e2d3
.word 0x600df00d, 0x000000a7

.org ERRORS
.word 0x11223344, 0x55667788
.word 0xcafef00d, 0x99aabbcc
