; Guards of 1 to 8 blocks with CRC-64/NVME, CRC-32C and CRC-16/T10-DIF contexts
;! data 0x0 0x11000 random
;! data 0x18000 0x1000 zero
;! check 0x18000 0x1000
        crcctx ctx0, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        crcctx ctx1, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        crcctx ctx2, 16, 0x8BB7, 0, 0, 0, r20, r21
        li r9, 0x18000
; extended layout, 512-byte blocks 528 apart from an aligned start
        li r1, 0x100
        li r2, 512
        li r3, 528
        vguard v1, r1, r2, r3, ctx0, 1
        vguard v2, r1, r2, r3, ctx0, 2
        vguard v3, r1, r2, r3, ctx0, 3
        vguard v4, r1, r2, r3, ctx0, 4
        vguard v5, r1, r2, r3, ctx0, 5
        vguard v6, r1, r2, r3, ctx0, 6
        vguard v7, r1, r2, r3, ctx0, 7
        vguard v8, r1, r2, r3, ctx0, 8
        vst v1, 0(r9)
        vst v2, 64(r9)
        vst v3, 128(r9)
        vst v4, 192(r9)
        vst v5, 256(r9)
        vst v6, 320(r9)
        vst v7, 384(r9)
        vst v8, 448(r9)
; separate metadata layout, contiguous blocks from an odd start
        li r1, 0x4003
        mov r3, r2
        vguard v9, r1, r2, r3, ctx1, 1
        vguard v10, r1, r2, r3, ctx1, 2
        vguard v11, r1, r2, r3, ctx1, 3
        vguard v12, r1, r2, r3, ctx1, 4
        vguard v13, r1, r2, r3, ctx1, 5
        vguard v14, r1, r2, r3, ctx1, 6
        vguard v15, r1, r2, r3, ctx1, 7
        vguard v16, r1, r2, r3, ctx1, 8
        vst v9, 512(r9)
        vst v10, 576(r9)
        vst v11, 640(r9)
        vst v12, 704(r9)
        vst v13, 768(r9)
        vst v14, 832(r9)
        vst v15, 896(r9)
        vst v16, 960(r9)
; 4,096-byte blocks 4,112 apart, T10-DIF guards
        li r1, 0x20
        li r2, 4096
        li r3, 4112
        vguard v17, r1, r2, r3, ctx2, 1
        vguard v18, r1, r2, r3, ctx2, 2
        vguard v19, r1, r2, r3, ctx2, 3
        vguard v20, r1, r2, r3, ctx2, 4
        vguard v21, r1, r2, r3, ctx2, 5
        vguard v22, r1, r2, r3, ctx2, 6
        vguard v23, r1, r2, r3, ctx2, 7
        vguard v24, r1, r2, r3, ctx2, 8
        vst v17, 1024(r9)
        vst v18, 1088(r9)
        vst v19, 1152(r9)
        vst v20, 1216(r9)
        vst v21, 1280(r9)
        vst v22, 1344(r9)
        vst v23, 1408(r9)
        vst v24, 1472(r9)
; sizes around a 64-byte beat, blocks that start and end inside one beat
        li r2, 1
        li r3, 1
        vguard v25, r0, r2, r3, ctx0, 8
        li r1, 0x3F
        li r2, 63
        li r3, 64
        vguard v26, r1, r2, r3, ctx1, 8
        li r2, 65
        li r3, 200
        vguard v27, r1, r2, r3, ctx2, 7
        li r1, 0x1001
        li r2, 64
        li r3, 129
        vguard v28, r1, r2, r3, ctx0, 6
        li r1, 0x2022
        li r2, 4097
        li r3, 4160
        vguard v29, r1, r2, r3, ctx1, 3
        li r1, 0x7
        li r2, 2
        li r3, 3
        vguard v30, r1, r2, r3, ctx2, 8
; the largest block, and v0 and v31 as destinations
        li r2, 65535
        vguard v0, r0, r2, r2, ctx0, 1
        li r1, 0x10
        li r3, 0x10000
        li r2, 16
        vguard v31, r1, r2, r3, ctx1, 1
        vst v25, 1536(r9)
        vst v26, 1600(r9)
        vst v27, 1664(r9)
        vst v28, 1728(r9)
        vst v29, 1792(r9)
        vst v30, 1856(r9)
        vst v0, 1920(r9)
        vst v31, 1984(r9)
        halt
