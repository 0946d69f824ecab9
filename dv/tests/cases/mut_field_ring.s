; Field extracts and inserts across the 64-byte beats of a frame that is still
; arriving, written by dv/tests/field/gen_field_ring.py. Lanes 0 to 7 start in the
; eight bytes below a beat that is not yet written, so that every field that runs
; into the next word must wait for that beat, and a byte offset in the position
; moves them up to three bytes into it. After tlast, fields that cross words
; outside the ring must not wait for the ring's free space.
;! frame 2200
;! rx_beat_gap 300
;! data 0x4000 1024 random
;! data 0x1ffc0 64 random
;! data 0x5000 64 random
; r7 frame start, v30 lane offsets (lanes 0 to 7 from -8, lanes 8 to 15 a beat lower)
        li r1, 0x1
        msetl m1, r1
        li r2, 0x3FFFF
        li r3, 0xFF00
        msetl m2, r3
        li r4, 72
        viota.32 v30
        vbcst.32 v29, r4
        vsub.32 v30, v30, v29, m2
        li r4, 0x5000
        vld v28, 0(r4)
; wait for the first beat
spin:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, spin
        and r7, r5, r2
; beat 2 at byte 128
        li r5, 120
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v10, v4, 7, 2
        vxtr v11, v4, 8, 1
        vxtr v12, v4, 5, 5
        vxtr v13, v4, 2, 10
        vxtr v14, v4, 31, 14
        vxtr v15, v4, 28, 19
        vxtr v16, v4, 25, 24
        vxtr v17, v4, 22, 28
        vxtr v18, v4, 19, 1
        li r5, 120
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 0, 1
        vxtr v19, v5, 0, 1
; beat 3 at byte 192
        li r5, 184
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v20, v3, 7, 3
        vxtr v21, v3, 16, 6
        vxtr v22, v3, 13, 10
        vxtr v23, v3, 10, 15
        vxtr v24, v3, 7, 19
        vxtr v25, v3, 4, 24
        vxtr v26, v3, 1, 29
        vxtr v27, v3, 30, 1
        vxtr v10, v3, 27, 6
        li r5, 184
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 3, 8
        vxtr v11, v5, 3, 8
; beat 4 at byte 256
        li r5, 248
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v12, v4, 7, 4
        vxtr v13, v4, 24, 11
        vxtr v14, v4, 21, 15
        vxtr v15, v4, 18, 20
        vxtr v16, v4, 15, 24
        vxtr v17, v4, 12, 29
        vxtr v18, v4, 9, 2
        vxtr v19, v4, 6, 6
        vxtr v20, v4, 3, 11
        li r5, 248
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 6, 15
        vxtr v21, v5, 6, 15
; beat 5 at byte 320
        li r5, 312
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v22, v3, 7, 5
        vxtr v23, v3, 0, 16
        vxtr v24, v3, 29, 20
        vxtr v25, v3, 26, 25
        vxtr v26, v3, 23, 29
        vxtr v27, v3, 20, 2
        vxtr v10, v3, 17, 7
        vxtr v11, v3, 14, 11
        vxtr v12, v3, 11, 16
        li r5, 312
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 1, 22
        vxtr v13, v5, 1, 22
; beat 6 at byte 384
        li r5, 376
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v14, v4, 7, 6
        vxtr v15, v4, 8, 21
        vxtr v16, v4, 5, 25
        vxtr v17, v4, 2, 30
        vxtr v18, v4, 31, 2
        vxtr v19, v4, 28, 7
        vxtr v20, v4, 25, 12
        vxtr v21, v4, 22, 16
        vxtr v22, v4, 19, 21
        li r5, 376
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 4, 29
        vxtr v23, v5, 4, 29
; beat 7 at byte 448
        li r5, 440
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v24, v3, 6, 3
        vxtr v25, v3, 16, 26
        vxtr v26, v3, 13, 30
        vxtr v27, v3, 10, 3
        vxtr v10, v3, 7, 7
        vxtr v11, v3, 4, 12
        vxtr v12, v3, 1, 17
        vxtr v13, v3, 30, 21
        vxtr v14, v3, 27, 26
        li r5, 440
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 7, 4
        vxtr v15, v5, 7, 4
; beat 8 at byte 512
        li r5, 504
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v16, v4, 6, 4
        vxtr v17, v4, 24, 31
        vxtr v18, v4, 21, 3
        vxtr v19, v4, 18, 8
        vxtr v20, v4, 15, 12
        vxtr v21, v4, 12, 17
        vxtr v22, v4, 9, 22
        vxtr v23, v4, 6, 26
        vxtr v24, v4, 3, 31
        li r5, 504
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 2, 11
        vxtr v25, v5, 2, 11
; beat 9 at byte 576
        li r5, 568
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v26, v3, 6, 5
        vxtr v27, v3, 0, 4
        vxtr v10, v3, 29, 8
        vxtr v11, v3, 26, 13
        vxtr v12, v3, 23, 17
        vxtr v13, v3, 20, 22
        vxtr v14, v3, 17, 27
        vxtr v15, v3, 14, 31
        vxtr v16, v3, 11, 4
        li r5, 568
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 5, 18
        vxtr v17, v5, 5, 18
; beat 10 at byte 640
        li r5, 632
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v18, v4, 5, 4
        vxtr v19, v4, 8, 9
        vxtr v20, v4, 5, 13
        vxtr v21, v4, 2, 18
        vxtr v22, v4, 31, 22
        vxtr v23, v4, 28, 27
        vxtr v24, v4, 25, 32
        vxtr v25, v4, 22, 4
        vxtr v26, v4, 19, 9
        li r5, 632
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 0, 25
        vxtr v27, v5, 0, 25
; beat 11 at byte 704
        li r5, 696
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v10, v3, 0, 12
        vxtr v11, v3, 16, 14
        vxtr v12, v3, 13, 18
        vxtr v13, v3, 10, 23
        vxtr v14, v3, 7, 27
        vxtr v15, v3, 4, 32
        vxtr v16, v3, 1, 5
        vxtr v17, v3, 30, 9
        vxtr v18, v3, 27, 14
        li r5, 696
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 3, 32
        vxtr v19, v5, 3, 32
; beat 12 at byte 768
        li r5, 760
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v20, v4, 3, 20
        vxtr v21, v4, 24, 19
        vxtr v22, v4, 21, 23
        vxtr v23, v4, 18, 28
        vxtr v24, v4, 15, 32
        vxtr v25, v4, 12, 5
        vxtr v26, v4, 9, 10
        vxtr v27, v4, 6, 14
        vxtr v10, v4, 3, 19
        li r5, 760
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 6, 7
        vxtr v11, v5, 6, 7
; beat 13 at byte 832
        li r5, 824
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v12, v3, 1, 9
        vxtr v13, v3, 0, 24
        vxtr v14, v3, 29, 28
        vxtr v15, v3, 26, 1
        vxtr v16, v3, 23, 5
        vxtr v17, v3, 20, 10
        vxtr v18, v3, 17, 15
        vxtr v19, v3, 14, 19
        vxtr v20, v3, 11, 24
        li r5, 824
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 1, 14
        vxtr v21, v5, 1, 14
; beat 14 at byte 896
        li r5, 888
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v22, v4, 7, 2
        vxtr v23, v4, 8, 29
        vxtr v24, v4, 5, 1
        vxtr v25, v4, 2, 6
        vxtr v26, v4, 31, 10
        vxtr v27, v4, 28, 15
        vxtr v10, v4, 25, 20
        vxtr v11, v4, 22, 24
        vxtr v12, v4, 19, 29
        li r5, 888
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 4, 21
        vxtr v13, v5, 4, 21
; beat 15 at byte 960
        li r5, 952
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v14, v3, 7, 3
        vxtr v15, v3, 16, 2
        vxtr v16, v3, 13, 6
        vxtr v17, v3, 10, 11
        vxtr v18, v3, 7, 15
        vxtr v19, v3, 4, 20
        vxtr v20, v3, 1, 25
        vxtr v21, v3, 30, 29
        vxtr v22, v3, 27, 2
        li r5, 952
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 7, 28
        vxtr v23, v5, 7, 28
; beat 16 at byte 1024
        li r5, 1016
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v24, v4, 7, 4
        vxtr v25, v4, 24, 7
        vxtr v26, v4, 21, 11
        vxtr v27, v4, 18, 16
        vxtr v10, v4, 15, 20
        vxtr v11, v4, 12, 25
        vxtr v12, v4, 9, 30
        vxtr v13, v4, 6, 2
        vxtr v14, v4, 3, 7
        li r5, 1016
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 2, 3
        vxtr v15, v5, 2, 3
; beat 17 at byte 1088
        li r5, 1080
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v16, v3, 7, 5
        vxtr v17, v3, 0, 12
        vxtr v18, v3, 29, 16
        vxtr v19, v3, 26, 21
        vxtr v20, v3, 23, 25
        vxtr v21, v3, 20, 30
        vxtr v22, v3, 17, 3
        vxtr v23, v3, 14, 7
        vxtr v24, v3, 11, 12
        li r5, 1080
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 5, 10
        vxtr v25, v5, 5, 10
; beat 18 at byte 1152
        li r5, 1144
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v26, v4, 7, 6
        vxtr v27, v4, 8, 17
        vxtr v10, v4, 5, 21
        vxtr v11, v4, 2, 26
        vxtr v12, v4, 31, 30
        vxtr v13, v4, 28, 3
        vxtr v14, v4, 25, 8
        vxtr v15, v4, 22, 12
        vxtr v16, v4, 19, 17
        li r5, 1144
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 0, 17
        vxtr v17, v5, 0, 17
; beat 19 at byte 1216
        li r5, 1208
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v18, v3, 6, 3
        vxtr v19, v3, 16, 22
        vxtr v20, v3, 13, 26
        vxtr v21, v3, 10, 31
        vxtr v22, v3, 7, 3
        vxtr v23, v3, 4, 8
        vxtr v24, v3, 1, 13
        vxtr v25, v3, 30, 17
        vxtr v26, v3, 27, 22
        li r5, 1208
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 3, 24
        vxtr v27, v5, 3, 24
; beat 20 at byte 1280
        li r5, 1272
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v10, v4, 6, 4
        vxtr v11, v4, 24, 27
        vxtr v12, v4, 21, 31
        vxtr v13, v4, 18, 4
        vxtr v14, v4, 15, 8
        vxtr v15, v4, 12, 13
        vxtr v16, v4, 9, 18
        vxtr v17, v4, 6, 22
        vxtr v18, v4, 3, 27
        li r5, 1272
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 6, 31
        vxtr v19, v5, 6, 31
; beat 21 at byte 1344
        li r5, 1336
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v20, v3, 6, 5
        vxtr v21, v3, 0, 32
        vxtr v22, v3, 29, 4
        vxtr v23, v3, 26, 9
        vxtr v24, v3, 23, 13
        vxtr v25, v3, 20, 18
        vxtr v26, v3, 17, 23
        vxtr v27, v3, 14, 27
        vxtr v10, v3, 11, 32
        li r5, 1336
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 1, 6
        vxtr v11, v5, 1, 6
; beat 22 at byte 1408
        li r5, 1400
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v12, v4, 5, 4
        vxtr v13, v4, 8, 5
        vxtr v14, v4, 5, 9
        vxtr v15, v4, 2, 14
        vxtr v16, v4, 31, 18
        vxtr v17, v4, 28, 23
        vxtr v18, v4, 25, 28
        vxtr v19, v4, 22, 32
        vxtr v20, v4, 19, 5
        li r5, 1400
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 4, 13
        vxtr v21, v5, 4, 13
; beat 23 at byte 1472
        li r5, 1464
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v22, v3, 0, 12
        vxtr v23, v3, 16, 10
        vxtr v24, v3, 13, 14
        vxtr v25, v3, 10, 19
        vxtr v26, v3, 7, 23
        vxtr v27, v3, 4, 28
        vxtr v10, v3, 1, 1
        vxtr v11, v3, 30, 5
        vxtr v12, v3, 27, 10
        li r5, 1464
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 7, 20
        vxtr v13, v5, 7, 20
; beat 24 at byte 1536
        li r5, 1528
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v14, v4, 3, 20
        vxtr v15, v4, 24, 15
        vxtr v16, v4, 21, 19
        vxtr v17, v4, 18, 24
        vxtr v18, v4, 15, 28
        vxtr v19, v4, 12, 1
        vxtr v20, v4, 9, 6
        vxtr v21, v4, 6, 10
        vxtr v22, v4, 3, 15
        li r5, 1528
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 2, 27
        vxtr v23, v5, 2, 27
; beat 25 at byte 1600
        li r5, 1592
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v24, v3, 1, 9
        vxtr v25, v3, 0, 20
        vxtr v26, v3, 29, 24
        vxtr v27, v3, 26, 29
        vxtr v10, v3, 23, 1
        vxtr v11, v3, 20, 6
        vxtr v12, v3, 17, 11
        vxtr v13, v3, 14, 15
        vxtr v14, v3, 11, 20
        li r5, 1592
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 5, 2
        vxtr v15, v5, 5, 2
; beat 26 at byte 1664
        li r5, 1656
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v16, v4, 7, 2
        vxtr v17, v4, 8, 25
        vxtr v18, v4, 5, 29
        vxtr v19, v4, 2, 2
        vxtr v20, v4, 31, 6
        vxtr v21, v4, 28, 11
        vxtr v22, v4, 25, 16
        vxtr v23, v4, 22, 20
        vxtr v24, v4, 19, 25
        li r5, 1656
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 0, 9
        vxtr v25, v5, 0, 9
; beat 27 at byte 1728
        li r5, 1720
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v26, v3, 7, 3
        vxtr v27, v3, 16, 30
        vxtr v10, v3, 13, 2
        vxtr v11, v3, 10, 7
        vxtr v12, v3, 7, 11
        vxtr v13, v3, 4, 16
        vxtr v14, v3, 1, 21
        vxtr v15, v3, 30, 25
        vxtr v16, v3, 27, 30
        li r5, 1720
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 3, 16
        vxtr v17, v5, 3, 16
; beat 28 at byte 1792
        li r5, 1784
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v18, v4, 7, 4
        vxtr v19, v4, 24, 3
        vxtr v20, v4, 21, 7
        vxtr v21, v4, 18, 12
        vxtr v22, v4, 15, 16
        vxtr v23, v4, 12, 21
        vxtr v24, v4, 9, 26
        vxtr v25, v4, 6, 30
        vxtr v26, v4, 3, 3
        li r5, 1784
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 6, 23
        vxtr v27, v5, 6, 23
; beat 29 at byte 1856
        li r5, 1848
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v10, v3, 7, 5
        vxtr v11, v3, 0, 8
        vxtr v12, v3, 29, 12
        vxtr v13, v3, 26, 17
        vxtr v14, v3, 23, 21
        vxtr v15, v3, 20, 26
        vxtr v16, v3, 17, 31
        vxtr v17, v3, 14, 3
        vxtr v18, v3, 11, 8
        li r5, 1848
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 1, 30
        vxtr v19, v5, 1, 30
; beat 30 at byte 1920
        li r5, 1912
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v20, v4, 7, 6
        vxtr v21, v4, 8, 13
        vxtr v22, v4, 5, 17
        vxtr v23, v4, 2, 22
        vxtr v24, v4, 31, 26
        vxtr v25, v4, 28, 31
        vxtr v26, v4, 25, 4
        vxtr v27, v4, 22, 8
        vxtr v10, v4, 19, 13
        li r5, 1912
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 4, 5
        vxtr v11, v5, 4, 5
; beat 31 at byte 1984
        li r5, 1976
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v12, v3, 6, 3
        vxtr v13, v3, 16, 18
        vxtr v14, v3, 13, 22
        vxtr v15, v3, 10, 27
        vxtr v16, v3, 7, 31
        vxtr v17, v3, 4, 4
        vxtr v18, v3, 1, 9
        vxtr v19, v3, 30, 13
        vxtr v20, v3, 27, 18
        li r5, 1976
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 7, 12
        vxtr v21, v5, 7, 12
; beat 32 at byte 2048
        li r5, 2040
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v4, v30, v2
        vxtr v22, v4, 6, 4
        vxtr v23, v4, 24, 23
        vxtr v24, v4, 21, 27
        vxtr v25, v4, 18, 32
        vxtr v26, v4, 15, 4
        vxtr v27, v4, 12, 9
        vxtr v10, v4, 9, 14
        vxtr v11, v4, 6, 18
        vxtr v12, v4, 3, 23
        li r5, 2040
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 2, 19
        vxtr v13, v5, 2, 19
; beat 33 at byte 2112
        li r5, 2104
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v3, v30, v2
        vxtr v14, v3, 6, 5
        vxtr v15, v3, 0, 28
        vxtr v16, v3, 29, 32
        vxtr v17, v3, 26, 5
        vxtr v18, v3, 23, 9
        vxtr v19, v3, 20, 14
        vxtr v20, v3, 17, 19
        vxtr v21, v3, 14, 23
        vxtr v22, v3, 11, 28
        li r5, 2104
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vins v28, v5, 5, 26
        vxtr v23, v5, 5, 26
; wait for tlast, then fields in the frame's last words
wait:   rxstat v6, v1, m1
        vext r8, v6, 0
        bge r8, r0, wait
        li r5, 2187
        add r6, r7, r5
        vbcst.32 v2, r6
        vadd.32 v5, v30, v2
        vxtr v24, v5, 7, 2
        vxtr v25, v5, 0, 32
        vxtr v26, v5, 5, 17
        vxtr v27, v5, 3, 29
        vxtr v10, v5, 6, 11
        vxtr v11, v5, 1, 24
        vxtr v12, v5, 7, 26
        vxtr v13, v5, 2, 8
; fields that cross words outside the ring while its free space is unwritten
        li r6, 0x4100
        vbcst.32 v2, r6
        viota.32 v5
        vadd.32 v5, v5, v2
        vxtr v14, v5, 7, 2
        vxtr v15, v5, 0, 32
        vxtr v16, v5, 4, 13
        vxtr v17, v5, 6, 27
        vxtr v18, v5, 2, 30
        vxtr v19, v5, 7, 9
        li r6, 0x41f8
        vbcst.32 v2, r6
        viota.32 v5
        vadd.32 v5, v5, v2
        vxtr v20, v5, 7, 2
        vxtr v21, v5, 0, 32
        vxtr v22, v5, 4, 13
        vxtr v23, v5, 6, 27
        vxtr v24, v5, 2, 30
        vxtr v25, v5, 7, 9
        li r6, 0x1ffc8
        vbcst.32 v2, r6
        viota.32 v5
        vadd.32 v5, v5, v2
        vxtr v26, v5, 7, 2
        vxtr v27, v5, 0, 32
        vxtr v10, v5, 4, 13
        vxtr v11, v5, 6, 27
        vxtr v12, v5, 2, 30
        vxtr v13, v5, 7, 9
        li r6, 0x4200
        vbcst.32 v2, r6
        viota.32 v5
        vslli.32 v5, v5, 2
        vadd.32 v5, v5, v2
        vins v28, v5, 21, 19
        vxtr v10, v5, 16, 32
        halt
