.equ OUT, 0x20000

; ASCENDING LENGTHS
  L0: pseti p2, 42445
  A0: add r10, r0, -2529 o0>A1 | A1: add r10, r0, -2529 d0>A0
  A1: add r11, r10, -4209 d0>A0 | A0: add r11, r10, -4209 o0>A1 | L0: pseti p3, 9494
{ A1: add r12, r11, 991 d0>A0
  A3: add r13, r0, 4548 d1>A2
  A2: add r13, r0, 4548 o1>A3
  A0: add r12, r11, 991 o0>A1 }
{ A1: add r14, r12, -4386 d0>A0
  A2: add r15, r13, -3592 o1>A3
  L1: pseti p4, 56838
  A0: add r14, r12, -4386 o0>A1
  A3: add r15, r13, -3592 d1>A2 }
{ A3: add r17, r15, 1955 d1>A2
  L1: pseti p4, 16226
  A2: add r17, r15, 1955 o1>A3
  A0: add r16, r14, 4028 o0>A1
  L0: pseti p3, 7747
  A1: add r16, r14, 4028 d0>A0 }
{ L1: pseti p4, 17455
  L0: pseti p3, 6105
  B: bnop
  A0: add r18, r16, -4188 o0>A1
  A1: add r18, r16, -4188 d0>A0
  A3: add r19, r17, -1378 d1>A2
  A2: add r19, r17, -1378 o1>A3 }
  L0: pseti p2, 23688
  A1: add r20, r18, -3312 d0>A0 | A0: add r20, r18, -3312 o0>A1
  A1: add r21, r20, 1101 d0>A0 | A0: add r21, r20, 1101 o0>A1 | L0: pseti p3, 12770
{ A0: add r22, r21, 4246 o0>A1
  A2: add r23, r19, -4024 o1>A3
  A3: add r23, r19, -4024 d1>A2
  A1: add r22, r21, 4246 d0>A0 }
{ A1: add r24, r22, 146 d0>A0
  A3: add r25, r23, 2628 d1>A2
  A0: add r24, r22, 146 o0>A1
  L1: pseti p4, 59399
  A2: add r25, r23, 2628 o1>A3 }
{ A1: add r26, r24, -1001 d0>A0
  A0: add r26, r24, -1001 o0>A1
  L0: pseti p3, 39354
  L1: pseti p4, 64895
  A3: add r27, r25, -3659 d1>A2
  A2: add r27, r25, -3659 o1>A3 }
{ L1: pseti p4, 21621
  A0: add r28, r26, -3066 o0>A1
  L0: pseti p3, 54804
  A3: add r29, r27, 3387 d1>A2
  A1: add r28, r26, -3066 d0>A0
  A2: add r29, r27, 3387 o1>A3
  B: bnop }
  L0: pseti p2, 10173
  A0: add r30, r28, 4143 o0>A1 | A1: add r30, r28, 4143 d0>A0
  A0: add r31, r30, 572 o0>A1 | A1: add r31, r30, 572 d0>A0 | L0: pseti p3, 45898
{ A2: add r33, r29, 2474 o1>A3
  A1: add r32, r31, 4501 d0>A0
  A3: add r33, r29, 2474 d1>A2
  A0: add r32, r31, 4501 o0>A1 }
{ A0: add r34, r32, 2767 o0>A1
  L1: pseti p4, 7952
  A1: add r34, r32, 2767 d0>A0
  A3: add r35, r33, -3936 d1>A2
  A2: add r35, r33, -3936 o1>A3 }
{ A2: add r37, r35, -4631 o1>A3
  A3: add r37, r35, -4631 d1>A2
  L1: pseti p4, 46591
  A0: add r36, r34, 685 o0>A1
  L0: pseti p3, 60515
  A1: add r36, r34, 685 d0>A0 }
{ A2: add r39, r37, -291 o1>A3
  A1: add r38, r36, -1425 d0>A0
  L0: pseti p3, 16952
  A0: add r38, r36, -1425 o0>A1
  L1: pseti p4, 32455
  B: bnop
  A3: add r39, r37, -291 d1>A2 }
  L0: pseti p2, 52644
  A0: add r40, r38, 4002 o0>A1 | A1: add r40, r38, 4002 d0>A0
  A0: add r41, r40, -2757 o0>A1 | A1: add r41, r40, -2757 d0>A0 | L0: pseti p3, 56429
{ A1: add r42, r41, 1804 d0>A0
  A2: add r43, r39, 878 o1>A3
  A0: add r42, r41, 1804 o0>A1
  A3: add r43, r39, 878 d1>A2 }
{ A2: add r45, r43, -2113 o1>A3
  A3: add r45, r43, -2113 d1>A2
  A0: add r44, r42, -3641 o0>A1
  L1: pseti p4, 19830
  A1: add r44, r42, -3641 d0>A0 }
{ L1: pseti p4, 36953
  L0: pseti p3, 34438
  A2: add r47, r45, -2013 o1>A3
  A3: add r47, r45, -2013 d1>A2
  A1: add r46, r44, 4652 d0>A0
  A0: add r46, r44, 4652 o0>A1 }
{ A3: add r49, r47, 4278 d1>A2
  A2: add r49, r47, 4278 o1>A3
  A1: add r48, r46, 4991 d0>A0
  A0: add r48, r46, 4991 o0>A1
  B: bnop
  L0: pseti p3, 41761
  L1: pseti p4, 16448 }
  L0: pseti p2, 52175
  A0: add r10, r48, 1536 o0>A1 | A1: add r10, r48, 1536 d0>A0
  A0: add r11, r10, -3304 o0>A1 | A1: add r11, r10, -3304 d0>A0 | L0: pseti p3, 63114
{ A2: add r13, r49, -1878 o1>A3
  A1: add r12, r11, -3981 d0>A0
  A3: add r13, r49, -1878 d1>A2
  A0: add r12, r11, -3981 o0>A1 }
{ A1: add r14, r12, -2341 d0>A0
  A2: add r15, r13, -3199 o1>A3
  A3: add r15, r13, -3199 d1>A2
  A0: add r14, r12, -2341 o0>A1
  L1: pseti p4, 44571 }
{ A2: add r17, r15, -2522 o1>A3
  A1: add r16, r14, 4286 d0>A0
  A3: add r17, r15, -2522 d1>A2
  L1: pseti p4, 47659
  A0: add r16, r14, 4286 o0>A1
  L0: pseti p3, 13299 }
{ L0: pseti p3, 45533
  A2: add r19, r17, -868 o1>A3
  A1: add r18, r16, -2567 d0>A0
  B: bnop
  L1: pseti p4, 47731
  A0: add r18, r16, -2567 o0>A1
  A3: add r19, r17, -868 d1>A2 }
  L0: pseti p2, 63417
  A1: add r20, r18, 109 d0>A0 | A0: add r20, r18, 109 o0>A1
  A0: add r21, r20, -2639 o0>A1 | A1: add r21, r20, -2639 d0>A0 | L0: pseti p3, 13393
{ A3: add r23, r19, 2841 d1>A2
  A0: add r22, r21, -663 o0>A1
  A2: add r23, r19, 2841 o1>A3
  A1: add r22, r21, -663 d0>A0 }
{ A3: add r25, r23, 3654 d1>A2
  L1: pseti p4, 47415
  A2: add r25, r23, 3654 o1>A3
  A0: add r24, r22, -1638 o0>A1
  A1: add r24, r22, -1638 d0>A0 }
{ L0: pseti p3, 48064
  A0: add r26, r24, -3509 o0>A1
  A3: add r27, r25, -722 d1>A2
  L1: pseti p4, 21894
  A1: add r26, r24, -3509 d0>A0
  A2: add r27, r25, -722 o1>A3 }
{ B: bnop
  A0: add r28, r26, -1803 o0>A1
  L1: pseti p4, 29719
  A2: add r29, r27, -1078 o1>A3
  A3: add r29, r27, -1078 d1>A2
  L0: pseti p3, 52518
  A1: add r28, r26, -1803 d0>A0 }
  L0: pseti p2, 3661
  A0: add r30, r28, -423 o0>A1 | A1: add r30, r28, -423 d0>A0
  A0: add r31, r30, -754 o0>A1 | A1: add r31, r30, -754 d0>A0 | L0: pseti p3, 25381
{ A1: add r32, r31, 2327 d0>A0
  A3: add r33, r29, 726 d1>A2
  A0: add r32, r31, 2327 o0>A1
  A2: add r33, r29, 726 o1>A3 }
{ A3: add r35, r33, -1284 d1>A2
  L1: pseti p4, 61614
  A0: add r34, r32, -3327 o0>A1
  A2: add r35, r33, -1284 o1>A3
  A1: add r34, r32, -3327 d0>A0 }
{ A2: add r37, r35, -4969 o1>A3
  A3: add r37, r35, -4969 d1>A2
  A1: add r36, r34, 4998 d0>A0
  L0: pseti p3, 62845
  A0: add r36, r34, 4998 o0>A1
  L1: pseti p4, 45089 }
{ A2: add r39, r37, -2076 o1>A3
  B: bnop
  A1: add r38, r36, 2832 d0>A0
  L0: pseti p3, 56875
  A3: add r39, r37, -2076 d1>A2
  L1: pseti p4, 43583
  A0: add r38, r36, 2832 o0>A1 }
  L0: pseti p2, 20821
  A1: add r40, r38, -2215 d0>A0 | A0: add r40, r38, -2215 o0>A1
  A0: add r41, r40, -4549 o0>A1 | A1: add r41, r40, -4549 d0>A0 | L0: pseti p3, 19811
{ A0: add r42, r41, -2606 o0>A1
  A1: add r42, r41, -2606 d0>A0
  A2: add r43, r39, 4762 o1>A3
  A3: add r43, r39, 4762 d1>A2 }
{ A1: add r44, r42, -2446 d0>A0
  A3: add r45, r43, 3989 d1>A2
  A2: add r45, r43, 3989 o1>A3
  L1: pseti p4, 17168
  A0: add r44, r42, -2446 o0>A1 }
{ A3: add r47, r45, -2719 d1>A2
  L1: pseti p4, 25533
  L0: pseti p3, 56860
  A2: add r47, r45, -2719 o1>A3
  A0: add r46, r44, 3627 o0>A1
  A1: add r46, r44, 3627 d0>A0 }
{ L1: pseti p4, 33995
  B: bnop
  A2: add r49, r47, -1060 o1>A3
  A0: add r48, r46, 3211 o0>A1
  A1: add r48, r46, 3211 d0>A0
  A3: add r49, r47, -1060 d1>A2
  L0: pseti p3, 42728 }

; DESCENDING LENGTHS
{ A2: add r11, r49, 4557 o1>A3
  A3: add r11, r49, 4557 d1>A2
  L1: pseti p4, 17139
  A0: add r10, r48, 2506 o0>A1
  B: bnop
  A1: add r10, r48, 2506 d0>A0
  L0: pseti p3, 55132 }
{ L1: pseti p4, 22589
  L0: pseti p3, 19634
  A2: add r13, r11, -4936 o1>A3
  A0: add r12, r10, 4970 o0>A1
  A3: add r13, r11, -4936 d1>A2
  A1: add r12, r10, 4970 d0>A0 }
{ A1: add r14, r12, 340 d0>A0
  A2: add r15, r13, 3492 o1>A3
  A3: add r15, r13, 3492 d1>A2
  L1: pseti p4, 63240
  A0: add r14, r12, 340 o0>A1 }
{ A3: add r17, r15, -4309 d1>A2
  A1: add r16, r14, -463 d0>A0
  A2: add r17, r15, -4309 o1>A3
  A0: add r16, r14, -463 o0>A1 }
  L0: pseti p3, 3652 | A1: add r18, r16, 4203 d0>A0 | A0: add r18, r16, 4203 o0>A1
  A1: add r19, r18, 334 d0>A0 | A0: add r19, r18, 334 o0>A1
  L0: pseti p2, 36331
{ B: bnop
  A0: add r20, r19, 2411 o0>A1
  A3: add r21, r17, 3325 d1>A2
  A1: add r20, r19, 2411 d0>A0
  A2: add r21, r17, 3325 o1>A3
  L0: pseti p3, 62657
  L1: pseti p4, 32460 }
{ L1: pseti p4, 57949
  L0: pseti p3, 51427
  A3: add r23, r21, -3008 d1>A2
  A1: add r22, r20, 1826 d0>A0
  A0: add r22, r20, 1826 o0>A1
  A2: add r23, r21, -3008 o1>A3 }
{ A3: add r25, r23, -40 d1>A2
  L1: pseti p4, 16036
  A0: add r24, r22, -1516 o0>A1
  A2: add r25, r23, -40 o1>A3
  A1: add r24, r22, -1516 d0>A0 }
{ A3: add r27, r25, 2663 d1>A2
  A0: add r26, r24, -2752 o0>A1
  A2: add r27, r25, 2663 o1>A3
  A1: add r26, r24, -2752 d0>A0 }
  A1: add r28, r26, 1525 d0>A0 | L0: pseti p3, 63866 | A0: add r28, r26, 1525 o0>A1
  A0: add r29, r28, -2355 o0>A1 | A1: add r29, r28, -2355 d0>A0
  L0: pseti p2, 52928
{ A3: add r31, r27, 1902 d1>A2
  L0: pseti p3, 25656
  A1: add r30, r29, 556 d0>A0
  L1: pseti p4, 46742
  B: bnop
  A0: add r30, r29, 556 o0>A1
  A2: add r31, r27, 1902 o1>A3 }
{ A1: add r32, r30, 2216 d0>A0
  A0: add r32, r30, 2216 o0>A1
  A3: add r33, r31, -4704 d1>A2
  A2: add r33, r31, -4704 o1>A3
  L1: pseti p4, 43450
  L0: pseti p3, 50376 }
{ A3: add r35, r33, -1256 d1>A2
  L1: pseti p4, 13733
  A1: add r34, r32, -3152 d0>A0
  A2: add r35, r33, -1256 o1>A3
  A0: add r34, r32, -3152 o0>A1 }
{ A0: add r36, r34, -2026 o0>A1
  A2: add r37, r35, -570 o1>A3
  A3: add r37, r35, -570 d1>A2
  A1: add r36, r34, -2026 d0>A0 }
  A0: add r38, r36, 1651 o0>A1 | A1: add r38, r36, 1651 d0>A0 | L0: pseti p3, 19577
  A1: add r39, r38, 358 d0>A0 | A0: add r39, r38, 358 o0>A1
  L0: pseti p2, 36577
{ A1: add r40, r39, -4058 d0>A0
  A3: add r41, r37, -1997 d1>A2
  L0: pseti p3, 55747
  B: bnop
  L1: pseti p4, 9491
  A0: add r40, r39, -4058 o0>A1
  A2: add r41, r37, -1997 o1>A3 }
{ L0: pseti p3, 15948
  L1: pseti p4, 59477
  A1: add r42, r40, -3909 d0>A0
  A3: add r43, r41, -668 d1>A2
  A2: add r43, r41, -668 o1>A3
  A0: add r42, r40, -3909 o0>A1 }
{ A2: add r45, r43, 3632 o1>A3
  L1: pseti p4, 31252
  A3: add r45, r43, 3632 d1>A2
  A1: add r44, r42, -4293 d0>A0
  A0: add r44, r42, -4293 o0>A1 }
{ A0: add r46, r44, -2033 o0>A1
  A1: add r46, r44, -2033 d0>A0
  A3: add r47, r45, -1695 d1>A2
  A2: add r47, r45, -1695 o1>A3 }
  A0: add r48, r46, 3701 o0>A1 | L0: pseti p3, 26983 | A1: add r48, r46, 3701 d0>A0
  A1: add r49, r48, 3193 d0>A0 | A0: add r49, r48, 3193 o0>A1
  L0: pseti p2, 35457
{ L1: pseti p4, 4843
  A3: add r11, r47, -4703 d1>A2
  A2: add r11, r47, -4703 o1>A3
  A1: add r10, r49, 685 d0>A0
  L0: pseti p3, 32826
  B: bnop
  A0: add r10, r49, 685 o0>A1 }
{ A0: add r12, r10, -975 o0>A1
  A1: add r12, r10, -975 d0>A0
  A2: add r13, r11, 2324 o1>A3
  L0: pseti p3, 13930
  A3: add r13, r11, 2324 d1>A2
  L1: pseti p4, 56646 }
{ A0: add r14, r12, -1475 o0>A1
  A2: add r15, r13, -1239 o1>A3
  A3: add r15, r13, -1239 d1>A2
  L1: pseti p4, 44918
  A1: add r14, r12, -1475 d0>A0 }
{ A2: add r17, r15, -2874 o1>A3
  A1: add r16, r14, -4109 d0>A0
  A3: add r17, r15, -2874 d1>A2
  A0: add r16, r14, -4109 o0>A1 }
  A1: add r18, r16, 2057 d0>A0 | L0: pseti p3, 21397 | A0: add r18, r16, 2057 o0>A1
  A0: add r19, r18, 1240 o0>A1 | A1: add r19, r18, 1240 d0>A0
  L0: pseti p2, 31747
{ L0: pseti p3, 60221
  L1: pseti p4, 24294
  B: bnop
  A0: add r20, r19, -199 o0>A1
  A3: add r21, r17, -4259 d1>A2
  A2: add r21, r17, -4259 o1>A3
  A1: add r20, r19, -199 d0>A0 }
{ L0: pseti p3, 42406
  L1: pseti p4, 32040
  A3: add r23, r21, 3963 d1>A2
  A1: add r22, r20, 389 d0>A0
  A2: add r23, r21, 3963 o1>A3
  A0: add r22, r20, 389 o0>A1 }
{ A2: add r25, r23, 494 o1>A3
  L1: pseti p4, 50020
  A1: add r24, r22, -4983 d0>A0
  A3: add r25, r23, 494 d1>A2
  A0: add r24, r22, -4983 o0>A1 }
{ A2: add r27, r25, 3269 o1>A3
  A1: add r26, r24, -934 d0>A0
  A3: add r27, r25, 3269 d1>A2
  A0: add r26, r24, -934 o0>A1 }
  L0: pseti p3, 18856 | A0: add r28, r26, -3530 o0>A1 | A1: add r28, r26, -3530 d0>A0
  A1: add r29, r28, 1454 d0>A0 | A0: add r29, r28, 1454 o0>A1
  L0: pseti p2, 39275

; SHUFFLED LENGTHS
{ A3: add r31, r27, -3918 d1>A2
  L1: pseti p4, 33055
  L0: pseti p3, 62109
  A1: add r30, r29, 3617 d0>A0
  A2: add r31, r27, -3918 o1>A3
  A0: add r30, r29, 3617 o0>A1
  B: bnop }
{ A2: add r33, r31, 2542 o1>A3
  A0: add r32, r30, -1220 o0>A1
  A1: add r32, r30, -1220 d0>A0
  A3: add r33, r31, 2542 d1>A2 }
  L0: pseti p2, 62784
{ A0: add r34, r32, -293 o0>A1
  L1: pseti p4, 10154
  A3: add r35, r33, -4235 d1>A2
  B: bnop
  A2: add r35, r33, -4235 o1>A3
  A1: add r34, r32, -293 d0>A0
  L0: pseti p3, 25990 }
{ L1: pseti p4, 1634
  A2: add r37, r35, -2814 o1>A3
  A1: add r36, r34, 4302 d0>A0
  A0: add r36, r34, 4302 o0>A1
  A3: add r37, r35, -2814 d1>A2 }
  L0: pseti p2, 13044
{ A0: add r38, r36, -1434 o0>A1
  A3: add r39, r37, 3021 d1>A2
  A1: add r38, r36, -1434 d0>A0
  A2: add r39, r37, 3021 o1>A3
  L1: pseti p4, 38123 }
  A1: add r40, r38, 2640 d0>A0 | A0: add r40, r38, 2640 o0>A1 | L0: pseti p3, 15532
  A1: add r41, r40, 106 d0>A0 | A0: add r41, r40, 106 o0>A1
{ A3: add r43, r39, -4714 d1>A2
  A0: add r42, r41, 2748 o0>A1
  A1: add r42, r41, 2748 d0>A0
  A2: add r43, r39, -4714 o1>A3 }
{ A3: add r45, r43, 2363 d1>A2
  A0: add r44, r42, 3300 o0>A1
  A1: add r44, r42, 3300 d0>A0
  A2: add r45, r43, 2363 o1>A3 }
  A1: add r46, r44, -1548 d0>A0 | A0: add r46, r44, -1548 o0>A1 | L0: pseti p3, 9779
  A0: add r47, r46, -2678 o0>A1 | A1: add r47, r46, -2678 d0>A0
  A0: add r48, r47, 890 o0>A1 | A1: add r48, r47, 890 d0>A0 | L0: pseti p3, 17380
{ A2: add r10, r45, 983 o1>A3
  L1: pseti p4, 65259
  L0: pseti p3, 30327
  A1: add r49, r48, -3154 d0>A0
  A0: add r49, r48, -3154 o0>A1
  B: bnop
  A3: add r10, r45, 983 d1>A2 }
{ L0: pseti p3, 39577
  A0: add r11, r49, 2385 o0>A1
  A1: add r11, r49, 2385 d0>A0
  L1: pseti p4, 18442
  A2: add r12, r10, 1642 o1>A3
  A3: add r12, r10, 1642 d1>A2 }
{ A0: add r13, r11, 428 o0>A1
  A3: add r14, r12, -4972 d1>A2
  A1: add r13, r11, 428 d0>A0
  A2: add r14, r12, -4972 o1>A3 }
{ A3: add r16, r14, -1793 d1>A2
  A0: add r15, r13, -3034 o0>A1
  A1: add r15, r13, -3034 d0>A0
  L1: pseti p4, 1536
  A2: add r16, r14, -1793 o1>A3 }
{ L1: pseti p4, 10013
  A0: add r17, r15, 1437 o0>A1
  A1: add r17, r15, 1437 d0>A0
  A3: add r18, r16, 1392 d1>A2
  A2: add r18, r16, 1392 o1>A3 }
{ A0: add r19, r17, -403 o0>A1
  A2: add r20, r18, -3334 o1>A3
  A3: add r20, r18, -3334 d1>A2
  L0: pseti p3, 6765
  A1: add r19, r17, -403 d0>A0
  L1: pseti p4, 37437 }
  L0: pseti p2, 41366
  L0: pseti p3, 48935 | A0: add r21, r19, -1890 o0>A1 | A1: add r21, r19, -1890 d0>A0
  L0: pseti p2, 52434
  A1: add r22, r21, 4079 d0>A0 | A0: add r22, r21, 4079 o0>A1
  A0: add r23, r22, -3680 o0>A1 | A1: add r23, r22, -3680 d0>A0 | L0: pseti p3, 6484
  A1: add r24, r23, 2386 d0>A0 | A0: add r24, r23, 2386 o0>A1
  A0: add r25, r24, -311 o0>A1 | A1: add r25, r24, -311 d0>A0
{ A0: add r26, r25, -4198 o0>A1
  A2: add r27, r20, 4012 o1>A3
  L1: pseti p4, 16686
  A3: add r27, r20, 4012 d1>A2
  A1: add r26, r25, -4198 d0>A0 }
{ A0: add r28, r26, -384 o0>A1
  L1: pseti p4, 34100
  L0: pseti p3, 33520
  A2: add r29, r27, -122 o1>A3
  A1: add r28, r26, -384 d0>A0
  A3: add r29, r27, -122 d1>A2 }
  L0: pseti p2, 15694
{ A0: add r30, r28, -2259 o0>A1
  A2: add r31, r29, -2352 o1>A3
  L1: pseti p4, 27246
  A1: add r30, r28, -2259 d0>A0
  A3: add r31, r29, -2352 d1>A2
  L0: pseti p3, 9852 }
  A0: add r32, r30, 2372 o0>A1 | A1: add r32, r30, 2372 d0>A0
{ L0: pseti p3, 25219
  A3: add r34, r31, 3974 d1>A2
  L1: pseti p4, 31992
  B: bnop
  A2: add r34, r31, 3974 o1>A3
  A1: add r33, r32, -2713 d0>A0
  A0: add r33, r32, -2713 o0>A1 }
  A0: add r35, r33, 1034 o0>A1 | A1: add r35, r33, 1034 d0>A0
  A1: add r36, r35, 4332 d0>A0 | A0: add r36, r35, 4332 o0>A1
{ A0: add r37, r36, -4671 o0>A1
  A2: add r38, r34, 1763 o1>A3
  B: bnop
  A3: add r38, r34, 1763 d1>A2
  A1: add r37, r36, -4671 d0>A0
  L0: pseti p3, 50179
  L1: pseti p4, 54248 }
{ A1: add r39, r37, -3984 d0>A0
  A3: add r40, r38, 3161 d1>A2
  A0: add r39, r37, -3984 o0>A1
  A2: add r40, r38, 3161 o1>A3
  L1: pseti p4, 36374 }
  L0: pseti p3, 35523 | A1: add r41, r39, -3483 d0>A0 | A0: add r41, r39, -3483 o0>A1
{ A3: add r43, r40, 2304 d1>A2
  A2: add r43, r40, 2304 o1>A3
  L0: pseti p3, 56601
  L1: pseti p4, 40896
  A1: add r42, r41, 1549 d0>A0
  A0: add r42, r41, 1549 o0>A1
  B: bnop }
{ L1: pseti p4, 23
  A1: add r44, r42, 4620 d0>A0
  A2: add r45, r43, 3025 o1>A3
  A3: add r45, r43, 3025 d1>A2
  A0: add r44, r42, 4620 o0>A1 }
{ A3: add r47, r45, -930 d1>A2
  A2: add r47, r45, -930 o1>A3
  A0: add r46, r44, 2355 o0>A1
  L1: pseti p4, 14292
  A1: add r46, r44, 2355 d0>A0 }
  L0: pseti p2, 59942
{ A1: add r48, r46, -3608 d0>A0
  A2: add r49, r47, 4035 o1>A3
  A3: add r49, r47, 4035 d1>A2
  A0: add r48, r46, -3608 o0>A1 }
{ B: bnop
  A0: add r10, r48, -1190 o0>A1
  L0: pseti p3, 4927
  A3: add r11, r49, 4328 d1>A2
  A2: add r11, r49, 4328 o1>A3
  L1: pseti p4, 39817
  A1: add r10, r48, -1190 d0>A0 }
{ A1: add r12, r10, -3371 d0>A0
  A0: add r12, r10, -3371 o0>A1
  A3: add r13, r11, -3848 d1>A2
  A2: add r13, r11, -3848 o1>A3 }
{ A3: add r15, r13, -726 d1>A2
  A0: add r14, r12, 1358 o0>A1
  A2: add r15, r13, -726 o1>A3
  A1: add r14, r12, 1358 d0>A0 }
{ A0: add r16, r14, -4829 o0>A1
  A3: add r17, r15, 3806 d1>A2
  A1: add r16, r14, -4829 d0>A0
  A2: add r17, r15, 3806 o1>A3 }
  L0: pseti p2, 41465
  A1: add r18, r16, -1030 d0>A0 | A0: add r18, r16, -1030 o0>A1 | L0: pseti p3, 62299
{ A1: add r19, r18, 3962 d0>A0
  L0: pseti p3, 3837
  A3: add r20, r17, -953 d1>A2
  A0: add r19, r18, 3962 o0>A1
  A2: add r20, r17, -953 o1>A3
  B: bnop
  L1: pseti p4, 53976 }
{ L0: pseti p3, 10628
  L1: pseti p4, 33719
  A0: add r21, r19, 3164 o0>A1
  A2: add r22, r20, 1881 o1>A3
  A3: add r22, r20, 1881 d1>A2
  A1: add r21, r19, 3164 d0>A0 }
  A0: add r23, r21, -4442 o0>A1 | A1: add r23, r21, -4442 d0>A0 | L0: pseti p3, 44309
{ L1: pseti p4, 885
  A1: add r24, r23, 936 d0>A0
  A3: add r25, r22, 1493 d1>A2
  A0: add r24, r23, 936 o0>A1
  L0: pseti p3, 25962
  A2: add r25, r22, 1493 o1>A3 }
  L0: pseti p2, 26268
{ A3: add r27, r25, -1823 d1>A2
  L1: pseti p4, 60963
  A0: add r26, r24, 107 o0>A1
  L0: pseti p3, 30252
  A2: add r27, r25, -1823 o1>A3
  A1: add r26, r24, 107 d0>A0 }
{ A2: add r29, r27, -1932 o1>A3
  L0: pseti p3, 29271
  L1: pseti p4, 63576
  A1: add r28, r26, 4995 d0>A0
  A0: add r28, r26, 4995 o0>A1
  A3: add r29, r27, -1932 d1>A2 }

; RESULTS
  L0: pseti p7, OUT
  L0: st.d r10, p7+=16 | L1: st.d r12, p7, 8
  L0: st.d r14, p7+=16 | L1: st.d r16, p7, 8
  L0: st.d r18, p7+=16 | L1: st.d r20, p7, 8
  L0: st.d r22, p7+=16 | L1: st.d r24, p7, 8
  L0: st.d r26, p7+=16 | L1: st.d r28, p7, 8
  L0: st.d r30, p7+=16 | L1: st.d r32, p7, 8
  L0: st.d r34, p7+=16 | L1: st.d r36, p7, 8
  L0: st.d r38, p7+=16 | L1: st.d r40, p7, 8
  L0: st.d r42, p7+=16 | L1: st.d r44, p7, 8
  L0: st.d r46, p7+=16 | L1: st.d r48, p7, 8
  L0: pget r50, p2 | L1: pget r51, p3
  L0: pget r52, p4
  L0: st.d r50, p7+=8 | L1: st.w r52, p7, 8
  B: halt
