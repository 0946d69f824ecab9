; CRC and checksum results through the scoreboard into every slot
;! data 0x0 1024 random
;! data 0x2000 512 zero
;! check 0x2000 512
        crcctx ctx0, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0x100
        li r2, 0x2000
        li r6, 96
; scalar producers into slot 3
        addi r3, r1, 8
        ccrc r7, r3, r6, ctx0
        lhu r13, 20(r1)
        andi r13, r13, 0xFF
        csum r14, r1, r13, r0
; CRC result into every slot
        ccrc r22, r1, r6, ctx0
        add r23, r22, r1
        ccrc r24, r1, r6, ctx0
        sw r24, 196(r2)
        csum r25, r1, r6, r0
        vbcst.16 v12, r25
        ccrc r26, r1, r6, ctx0
        andi r26, r26, 0x2FF
        ccrc r27, r1, r26, ctx0
        ccrc r28, r1, r6, ctx0
        addi r28, r0, 5
        ccrc r29, r1, r6, ctx0
        lw r29, 0(r1)
        halt
