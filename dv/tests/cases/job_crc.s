; CRC-32C and the Internet checksum of sixteen job packets, returned with each
; job's result: metadata bits 31:16 the checksum, 63:32 the CRC, 15:8 the tag
;! data 0x3000 256 zero
;! check 0x3000 256
        crcctx ctx1, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0x03FFFFFF
        li r2, 0x68000000
        li r3, 0x3000
        vbcst.32 v20, r1
        vbcst.32 v21, r2
        vbcst.32 v22, r0
        rxpop v1
        rxstat v4, v1
        rxmeta v5, v1, 0
        vst v1, 0(r3)
        vst v4, 64(r3)
        li r4, 0
        li r5, 64
        li r6, 0x3FFFF
        li r7, 0x3FFF
; one lane per round: start, length, CRC and checksum
lane:   add r9, r3, r4
        lw r8, 0(r9)
        lw r10, 64(r9)
        and r8, r8, r6
        and r10, r10, r7
        ccrc r11, r8, r10, ctx1
        csum r12, r8, r10, r0
        sw r11, 128(r9)
        sw r12, 192(r9)
        addi r4, r4, 4
        bne r4, r5, lane
; staged metadata and one descriptor per lane
        vld v6, 128(r3)
        vld v7, 192(r3)
        li r13, 0xFF00
        vbcst.32 v23, r13
        vand.32 v8, v5, v23
        vslli.32 v9, v7, 16
        vor.32 v8, v8, v9
        txmeta v8, v6
        vand.32 v2, v1, v20
        vor.32 v3, v2, v21
        txpush v3, v22
        halt
