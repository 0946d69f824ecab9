; CRC blocks answered out of order until the reorder buffer is full
;
; Six gathers of 16 words in sub-bank 0 hold that sub-bank for about 48
; cycles. The first CRC block covers sub-banks 0 to 15 and waits behind them,
; while the fifteen one-block CRCs behind it read sub-banks 16 to 31 and are
; answered first.
;! data 0x0 0x4000 random
;! data 0x8000 0x800 random
;! data 0x3000 256 zero
;! check 0x3000 256
        crcctx ctx1, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        viota.32 v1
        vslli.32 v2, v1, 7
        li r1, 0x8000
        li r2, 64
        li r3, 0x1000
        li r4, 0x1040
        li r30, 0x3000

; Lane i at 0x8000 + 128 i, every lane in sub-bank 0
        vldg v10, r1, v2
        vldg v11, r1, v2
        vldg v12, r1, v2
        vldg v13, r1, v2
        vldg v14, r1, v2
        vldg v15, r1, v2

; One block on sub-banks 0 to 15, then fifteen on sub-banks 16 to 31
        ccrc r16, r3, r2, ctx1 | addi r5, r4, 128
        ccrc r17, r4, r2, ctx1 | addi r6, r5, 128
        ccrc r18, r5, r2, ctx1 | addi r4, r6, 128
        ccrc r19, r6, r2, ctx1 | addi r5, r4, 128
        ccrc r21, r4, r2, ctx1 | addi r6, r5, 128
        ccrc r22, r5, r2, ctx1 | addi r4, r6, 128
        ccrc r23, r6, r2, ctx1 | addi r5, r4, 128
        ccrc r24, r4, r2, ctx1 | addi r6, r5, 128
        ccrc r25, r5, r2, ctx1 | addi r4, r6, 128
        ccrc r26, r6, r2, ctx1 | addi r5, r4, 128
        ccrc r27, r4, r2, ctx1 | addi r6, r5, 128
        ccrc r28, r5, r2, ctx1 | addi r4, r6, 128
        ccrc r29, r6, r2, ctx1 | addi r5, r4, 128
        ccrc r31, r4, r2, ctx1 | addi r6, r5, 128
        ccrc r7, r5, r2, ctx1
        ccrc r8, r6, r2, ctx1

; Results and gathered words for the memory check
        sw r16, 0(r30)
        sw r17, 4(r30)
        sw r18, 8(r30)
        sw r19, 12(r30)
        sw r21, 16(r30)
        sw r22, 20(r30)
        sw r23, 24(r30)
        sw r24, 28(r30)
        sw r25, 32(r30)
        sw r26, 36(r30)
        sw r27, 40(r30)
        sw r28, 44(r30)
        sw r29, 48(r30)
        sw r31, 52(r30)
        sw r7, 56(r30)
        sw r8, 60(r30)
        vst v10, 64(r30)
        vst v15, 128(r30)
        halt
