; Narrow and odd-width CRCs placed big-endian in the first bytes of each element (PR-05)
;! data 0x0 0x3000 random
;! data 0x18000 0x400 zero
;! check 0x18000 0x400
        crcctx ctx0, 5, 0x05, 0x1F, 0x1F, 1, r20, r21
        crcctx ctx1, 12, 0x80F, 0, 0, 0, r20, r21
        crcctx ctx2, 24, 0x864CFB, 0xB704CE, 0, 0, r20, r21
        crcctx ctx3, 40, 0x0004820009, 0, 0xFFFFFFFFFF, 0, r20, r21
        li r9, 0x18000
        li r1, 0x40
        li r2, 100
        li r3, 116
        vguard v1, r1, r2, r3, ctx0, 8
        vguard v2, r1, r2, r3, ctx1, 7
        vguard v3, r1, r2, r3, ctx2, 5
        vguard v4, r1, r2, r3, ctx3, 8
        vst v1, 0(r9)
        vst v2, 64(r9)
        vst v3, 128(r9)
        vst v4, 192(r9)
; widths 8, 33, 57 and 1, each a byte count of its own
        crcctx ctx0, 8, 0x07, 0, 0, 0, r20, r21
        crcctx ctx1, 33, 0x1A5C3E2F1, 0x12345678, 0x1FFFFFFFF, 1, r20, r21
        crcctx ctx2, 57, 0x1B2C3D4E5F60718, 0, 0, 1, r20, r21
        crcctx ctx3, 1, 0x1, 0, 0, 0, r20, r21
        li r1, 0x1233
        li r2, 513
        li r3, 530
        vguard v5, r1, r2, r3, ctx0, 3
        vguard v6, r1, r2, r3, ctx1, 8
        vguard v7, r1, r2, r3, ctx2, 4
        vguard v8, r1, r2, r3, ctx3, 8
        vst v5, 256(r9)
        vst v6, 320(r9)
        vst v7, 384(r9)
        vst v8, 448(r9)
        halt
