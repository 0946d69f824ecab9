; Back-to-back slot-1 bundles that keep the load-store queue and the
; queue-instruction buffer full while their answers are late. Each round
; starts a 4 KB block write to host memory through a slow memory slave and a
; CRC over the same source, then stores to the source's last 64 bytes, which
; the DMA reads last, so the store holds the head of the load-store queue and
; the loads, gathers, scatters, extracts and inserts behind it fill the queue.
; Gathers with every lane in sub-bank 0 keep the window slow. Queue
; instructions go between them, and the txpush of each round waits for tx
; queue room while egress is held back, so the four-entry buffer fills too.
; Every register write is compared with the model, and the scratch area and
; host memory are compared at the end.
;! frame 200 count=16
;! rx_start before
;! mem_profile slow
;! data 0x0 0x4000 random
;! data 0x4000 0x2000 zero
;! data 0x8000 0x1000 random
;! check 0x4000 0x2000
;! check 0x8000 0x1000
;! tx_ready_pattern 100 600 20 100
;! expect_span round 0xC0 0xD5 100
;! watchdog 40000
        rxpop v1
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0x2000
        li r8, 0x0
        li r9, 0x9
        li r10, 0x8000
        li r11, 0x1000
        li r20, 0x4000
        li r21, 0x4800
        li r22, 0x5000
        li r23, 0x03FFFFFF
        vbcst.32 v20, r23
        li r24, 0x10000000
        vbcst.32 v21, r24
        li r25, 0x2C000000
        vbcst.32 v23, r25
        li r26, 0x8000
        msetl m3, r26
        li r27, 0x03FC0000
        vbcst.32 v22, r27
        vbcst.32 v24, r22
        viota.32 v5
        vaddi.32 v4, v5, 31
        vslli.32 v4, v4, 2
        vslli.32 v2, v5, 7
        jmp setup2

        .org 0x80
setup2: vand.32 v30, v1, v20
        vor.32 v30, v30, v21
        vaddi.32 v11, v5, 7
        vaddi.32 v14, v5, 3
        vaddi.32 v19, v5, 11
        vaddi.32 v26, v5, 17
        vaddi.32 v31, v5, 29
        vaddi.32 v18, v5, 5
        vslli.32 v3, v5, 6
        vslli.32 v8, v5, 2
        vadd.32 v3, v3, v8
        li r30, 0x5400
        vbcst.32 v9, r30
        vslli.32 v8, v5, 5
        vadd.32 v9, v9, v8
        li r12, 12

; Each round; the block from 0xC0 to 0xD5 has no register dependences
        .org 0xC0
round:  dmwr t1, r8, r10, r11 | ccrc r15, r10, r11, ctx0
        vst v11, 4032(r10)
        vldg v10, r1, v2
        rxstat v12, v1
        vld v13, 0(r20)
        vsts v14, r21, v3
        rxmeta v16, v1, 0
        vld v17, 64(r10)
        txmeta v18, v1
        vst v19, 64(r20)
        txseg v24
        vldg v25, r1, v2
        txpush v30, v4
        vst v26, 128(r20)
        rxmeta v27, v1, 1
        vld v28, 256(r10)
        vxtr v29, v9, 12, 16
        vins v31, v9, 20, 12
        vldg v0, r1, v2
        vst v11, 4000(r10)
        rxstat v8, v1
        vsts v19, r22, v3
        dmwait r16, t1
        sw r15, 0(r20) | addi r12, r12, -1
        sw r16, 4(r20) | addi r8, r8, 0x1000
        vaddi.32 v11, v11, 1 | addi r20, r20, 256
        bne r12, r0, round

; Release through frame 15 only, with no ring segment
        vand.32 v9, v1, v22
        vor.32 v9, v9, v23
        txpush v9, v4, m3
        halt
