; Block and table writes to host memory through a slow memory slave, six on
; their own tags at once, so that the write path's reorder buffer fills while
; write data waits for WREADY. Gathers with every lane in sub-bank 0, a CRC and
; a checksum compete for the sub-banks, so the buffer's reads are answered out
; of order. Stores to the unread ends of two sources wait for the DMA to read
; them. Sources and host addresses start at odd bytes, and the lengths run
; from 777 to 12,000 bytes. Three rounds; host memory is compared with the
; model, which copies the source bytes at issue, and so are the statuses.
;! mem_profile slow
;! data 0x0 0x10000 random
;! data 0x10000 0x800 random
;! data 0x12000 0x100 zero
;! check 0x0 0x10000
;! check 0x12000 0x100
;! watchdog 40000
        crcctx ctx0, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0x10000
        li r3, 0xA800
        li r4, 4000
        li r8, 0x10000003
        li r9, 0x5
        li r16, 0x0003
        li r17, 5000
        li r18, 0x1401
        li r19, 9001
        li r20, 0x3805
        li r21, 3333
        li r22, 0x4A07
        li r23, 12000
        li r24, 0x7A11
        li r25, 777
        li r28, 0x134B
        li r29, 0x7CD2
        li r2, 0x12000
        li r7, 3
        viota.32 v1
        vslli.32 v2, v1, 7
        li r12, 0x9000
        vbcst.32 v7, r12
        vaddi.32 v20, v1, 9
        vaddi.32 v21, v1, 21

; Lane host offsets 0x803 i, lane sources 0x9000 + 0x101 i
        vslli.32 v5, v1, 11
        vslli.32 v8, v1, 1
        vadd.32 v5, v5, v8
        vadd.32 v5, v5, v1
        vslli.32 v6, v1, 8
        vadd.32 v6, v6, v1
        vadd.32 v6, v6, v7

round:  dmwr t0, r8, r16, r17 | addi r8, r8, 0x7FF1
        vldg v10, r1, v2 | ccrc r30, r3, r4, ctx0
        dmwr t1, r8, r18, r19 | addi r8, r8, 0x7FF1
        vldg v11, r1, v2
        dmwr t2, r8, r20, r21 | addi r8, r8, 0x7FF1
        vst v20, 0(r28)
        vldg v12, r1, v2
        dmwr t3, r8, r22, r23 | addi r8, r8, 0x7FF1
        dmtwr t4, r8, v5, v6 | addi r8, r8, 0x7FF1
        vldg v13, r1, v2 | csum r31, r3, r4, r0
        dmwr t5, r8, r24, r25 | addi r8, r8, 0x7FF1
        vst v21, 0(r29)
        vldg v14, r1, v2
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        sw r10, 0(r2) | addi r7, r7, -1
        sw r11, 4(r2) | vaddi.32 v20, v20, 1
        sw r12, 8(r2) | vaddi.32 v21, v21, 3
        sw r13, 12(r2)
        sw r14, 16(r2)
        sw r15, 20(r2)
        sw r30, 24(r2)
        sw r31, 28(r2) | addi r2, r2, 32
        bne r7, r0, round
        halt
