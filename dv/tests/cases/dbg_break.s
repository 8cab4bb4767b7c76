.equ DATA, 0x22000
.equ WATCH_LOAD, 0x23000
.equ WATCH_STORE, 0x24000

; PART 1: A BREAKPOINT ON EVERY BUNDLE OF A HARDWARE LOOP
  L0: pseti p0, DATA | L1: pseti p1, DATA+0x100
{ A0: add r1, r0, 0x55 o0>A1 | A1: add r1, r0, 0x55 d0>A0 }
  B: loop0 loop_last, 5
loop_first:
{ A0: add r1, r1, 3 o1>A1 | A1: add r1, r1, 3 d1>A0 }
loop_load:
  L0: ld.w r2, p0+=8 | L1: ld.w r3, p1+=8
loop_store:
  L0: st.w r1, p0, 0x200 | L1: st.w r2, p1, 0x200
loop_last:
{ A2: xor r4, r4, r2 o2>A3 | A3: xor r4, r4, r2 d2>A2 }

; PART 2: WATCHPOINTS ON BOTH SLOTS, LOADS AND STORES
; w_first loads on L0 and stores on L1, w_second the other way round. The
; low halves of both ranges take the first, the high halves the second.
  L0: pseti p2, WATCH_LOAD | L1: pseti p3, WATCH_STORE
  L0: pseti p4, WATCH_STORE+0x800 | L1: pseti p5, WATCH_LOAD+0x800
  B: loop0 w_last, 6
w_first:
  L0: ld.w r5, p2+=8 | L1: st.w r1, p3+=8
w_second:
  L0: st.w r5, p4+=8 | L1: ld.w r6, p5+=8
w_last:
{ A0: add r7, r5, r6 o3>A1 | A1: add r7, r5, r6 d3>A0 }

; PART 3: A BREAKPOINT BEHIND A VOTED BUNDLE
; The flip of A0 on 0x1234 is voted, and the bundles behind it replay. Eight
; bundles on each side keep the flip clear of redirects.
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
voted:
{ A0: add r10, r0, 0x1234 o4>A1 | A1: add r10, r0, 0x1234 d4>A0 }
after_vote:
{ A2: add r11, r10, 1 o5>A3 | A3: add r11, r10, 1 d5>A2 }
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: lnop
  L0: pseti p6, DATA+0x800
  L0: st.w r10, p6+=4 | L1: st.w r11, p6, 4
  L0: st.w r4, p6+=8 | L1: st.w r7, p6, 0
last:
  B: halt
