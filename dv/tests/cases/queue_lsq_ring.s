; Loads of ring bytes that ingress has not yet written hold the head of the
; load-store queue while frames of 2,000 bytes arrive with 24 idle cycles
; between beats. For each frame the program takes it with rxpop at its first
; beat, loads from its middle and its end, and issues stores, loads, gathers,
; scatters, extracts, inserts and rx queue instructions behind those loads,
; so the load-store queue fills, drains when the beat arrives and fills
; again. Two CRCs of the frame wait for the ring as well; the one over the
; whole frame with its FCS must give the CRC-32 residue 0x2144DF1C. The frame
; is sent with end kind 1 and a new FCS, releasing the ring through it, while
; egress is held back in phases.
;! frame 2000 count=8
;! rx_beat_gap 24
;! data 0x0 0x4000 random
;! data 0x4000 0x2000 zero
;! check 0x4000 0x2000
;! tx_ready_pattern 50 300 20 100
;! expect_span ring_wait 0x80 0x96 200
;! expect_word 0x4008 0x2144DF1C
;! expect_word 0x4108 0x2144DF1C
;! expect_word 0x4208 0x2144DF1C
;! expect_word 0x4308 0x2144DF1C
;! expect_word 0x4408 0x2144DF1C
;! expect_word 0x4508 0x2144DF1C
;! expect_word 0x4608 0x2144DF1C
;! expect_word 0x4708 0x2144DF1C
;! watchdog 40000
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r20, 0x4000
        li r21, 0x2000
        li r22, 0x4800
        li r23, 0x5400
        li r7, 1
        msetl m1, r7
        li r8, 1996
        li r10, 2000
        li r11, 0x3FFFF
        li r12, 8
        li r13, 0x34000000
        li r14, 0x03FFFFFF
        vbcst.32 v1, r0
        viota.32 v5
        vslli.32 v2, v5, 7
        vslli.32 v3, v5, 6
        vslli.32 v8, v5, 2
        vadd.32 v3, v3, v8
        vbcst.32 v9, r23
        vslli.32 v8, v5, 5
        vadd.32 v9, v9, v8
        vaddi.32 v11, v5, 7
        vaddi.32 v16, v5, 3
        vaddi.32 v23, v5, 11
        vaddi.32 v26, v5, 19
        vbcst.32 v4, r0
        jmp frame

; Take the next frame at its first beat
        .org 0x78
frame:  rxpop v1, m1
        vext r5, v1, 0
        bge r5, r0, frame
        and r6, r5, r11
        and r9, r5, r14
        or r9, r9, r13
        vbcst.32 v30, r9
        nop

; The block from 0x80 to 0x96 waits behind the first load
        .org 0x80
        vld v10, 1024(r6) | ccrc r15, r6, r8, ctx0
        vst v11, 0(r20)
        vld v12, 64(r20)
        vldg v13, r21, v2
        rxstat v14, v1
        vst v16, 128(r20)
        vsts v16, r22, v3
        rxmeta v17, v1, 0
        vld v18, 1900(r6) | ccrc r16, r6, r10, ctx0
        vxtr v19, v9, 8, 8
        vst v23, 192(r20)
        rxstat v24, v1
        vins v26, v9, 28, 12
        vldg v27, r21, v2
        vst v11, 64(r22)
        rxmeta v28, v1, 1
        vld v29, 128(r20)
        vsts v23, r23, v3
        vld v31, 0(r6)
        vst v26, 96(r22)
        vldg v0, r21, v2
        vxtr v25, v9, 30, 20
        vst v16, 160(r22)

; Wait for tlast, send the frame and release the ring through it
wait:   rxstat v7, v1, m1
        vext r17, v7, 0
        bge r17, r0, wait
        txpush v30, v4, m1
        sw r15, 4(r20) | addi r12, r12, -1
        sw r16, 8(r20) | vaddi.32 v11, v11, 1
        vst v10, 16(r20) | vaddi.32 v26, v26, 5
        addi r20, r20, 256
        bne r12, r0, frame
        halt
