; cctx of a guard's context right behind the guard, and a guard right behind a cctx
;! data 0x0 0x6000 random
;! data 0x18000 0x400 zero
;! check 0x18000 0x400
        crcctx ctx0, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        crcctx ctx1, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r9, 0x18000
        li r1, 0x80
        li r2, 512
        li r3, 528
        li r4, 0x12345678
        li r5, 0x9ABCDEF0
        li r6, 0x0F7B3D59
; INIT of the guard's context written in the next bundle. The unit takes its
; initial value from K10 and the model from INIT, so both fields are written.
        vguard v3, r1, r2, r3, ctx0, 8
        cctx ctx0, 2, r4, r5
        cctx ctx0, 14, r4, r5
        vguard v4, r1, r2, r3, ctx0, 8
; XOROUT and K11 written, then a guard of that context in the next bundle
        cctx ctx1, 3, r5, r0
        cctx ctx1, 15, r0, r6
        vguard v5, r1, r2, r3, ctx1, 4
        ccrc r10, r1, r2, ctx1
; another context written behind a guard
        vguard v6, r1, r2, r3, ctx0, 2
        cctx ctx2, 0, r2, r0
        vguard v7, r1, r2, r3, ctx0, 2
; the whole context rewritten as CRC-16/T10-DIF behind a guard, and back
        vguard v8, r1, r2, r3, ctx0, 8
        crcctx ctx0, 16, 0x8BB7, 0, 0, 0, r20, r21
        vguard v11, r1, r2, r3, ctx0, 8
        crcctx ctx0, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        vguard v12, r1, r2, r3, ctx0, 8
; XOROUT and K11 restored behind a guard of that context
        li r7, 0xFFFFFFFF
        li r8, 0xFFFFFFFF
        vguard v13, r1, r2, r3, ctx1, 8
        cctx ctx1, 3, r7, r0
        cctx ctx1, 15, r0, r8
        vguard v14, r1, r2, r3, ctx1, 8
        vst v3, 0(r9)
        vst v4, 64(r9)
        vst v5, 128(r9)
        vst v6, 192(r9)
        vst v7, 256(r9)
        vst v8, 320(r9)
        vst v11, 384(r9)
        vst v12, 448(r9)
        vst v13, 512(r9)
        vst v14, 576(r9)
        sw r10, 640(r9)
        halt
