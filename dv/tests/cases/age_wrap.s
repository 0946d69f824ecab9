; A store more than 128 bundles younger than a long CRC, into bytes the CRC has not read yet
;! data 0x0 61440 random
        crcctx ctx1, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0
        li r2, 60000
        li r6, 0x5A5A5A5A
        li r9, 32768
        ccrc r3, r1, r2, ctx1
; run far more bundles than half the sequence range while the CRC streams
        loopi 200, busy
busy:   addi r5, r5, 1
        sw r6, 26232(r9)
        lw r8, 26232(r9)
        add r7, r3, r0
        halt
