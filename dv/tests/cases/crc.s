; CRC and checksum commands: smoke test over a few lengths and offsets
;! data 0x0 4096 random
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        crcctx ctx1, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        crcctx ctx2, 64, 0x42F0E1EBA9EA3693, 0, 0, 0, r20, r21
        crcctx ctx3, 16, 0x1021, 0xFFFF, 0, 0, r20, r21
        li r1, 0
        li r2, 64
        ccrc r3, r1, r2, ctx0
        li r4, 1
        li r5, 1500
        ccrc r6, r4, r5, ctx1
        li r7, 0
        ccrc r7, r7, r0, ctx0
        li r8, 33
        li r9, 515
        ccrc r10, r8, r9, ctx2
        ccrc r12, r1, r9, ctx3
        csum r13, r1, r2, r0
        csum r14, r4, r5, r0
        li r15, 0x12345678
        csum r16, r8, r9, r15
        csum.z r17, r4, r0, r0
        ccrcsum r18, r8, r5, r15, ctx0
        ccrcsum.z r22, r4, r9, r0, ctx3
        li r24, 4000
        li r25, 63
        ccrc r26, r25, r24, ctx1 | add r27, r3, r6
; results used at once through the scoreboard
        add r28, r26, r22
        halt
