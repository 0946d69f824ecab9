; CRC-32C, CRC-64 and checksums at every start offset 0 to 63 and growing lengths
;! data 0x0 4096 random
        crcctx ctx1, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        crcctx ctx2, 64, 0x42F0E1EBA9EA3693, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        li r1, 0
        li r2, 0
        li r3, 0xBEEF
        loopi 64, sweep_end
        ccrc r5, r1, r2, ctx1
        csum.z r6, r1, r2, r3
        ccrc r8, r1, r2, ctx2
        ccrcsum r10, r1, r2, r3, ctx1
        addi r1, r1, 1
sweep_end: addi r2, r2, 37
        halt
