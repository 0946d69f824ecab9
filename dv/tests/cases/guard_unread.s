; Younger stores into the blocks and gaps of a running guard wait until it has read them
;! data 0x0 0x12000 random
;! data 0x18000 0x400 zero
;! check 0x0 0x12000
;! check 0x18000 0x400
        crcctx ctx0, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        crcctx ctx1, 16, 0x8BB7, 0, 0, 0, r20, r21
        li r9, 0x18000
        li r1, 0x1000
        li r2, 512
        li r3, 528
        li r4, 0x5A5AA5A5
        li r12, 0x2070
        vbcst.32 v9, r4
; an older store and a store of the same bundle are seen
        sw r4, 20(r1)
        sw r4, 600(r1) | vguard v3, r1, r2, r3, ctx0, 8
; younger stores: block 0's first word, the gap after block 0, block 7's last byte,
; a vector store across the end of block 1, its gap and block 2, and one past the end
        sw r4, 0(r1)
        sh r4, 512(r1)
        sb r4, 4207(r1)
        vst v9, 1000(r1)
        vst v9, 0(r12)
        vguard v4, r1, r2, r3, ctx0, 8
; a gap of 3,000 bytes between blocks 0 and 1, stored in its middle while the guard runs
        li r5, 3512
        vguard v5, r1, r2, r5, ctx1, 2
        vst v9, 1700(r1)
        sw r4, 3508(r1)
        vguard v6, r1, r2, r5, ctx1, 2
; a store far behind a long guard into its last block (more than 128 bundles)
        li r6, 0x2000
        li r7, 4096
        li r8, 4112
        vguard v7, r6, r7, r8, ctx1, 8
        loopi 150, busy
busy:   addi r10, r10, 1
        sw r4, 32764(r12)
        lw r11, 32764(r12)
        vguard v8, r6, r7, r8, ctx1, 8
        vst v3, 0(r9)
        vst v4, 64(r9)
        vst v5, 128(r9)
        vst v6, 192(r9)
        vst v7, 256(r9)
        vst v8, 320(r9)
        sw r11, 384(r9)
        halt
