; Guard block size 65,536 after one of 65,535, with a guard and a CRC in flight
;! expect fault COMMAND 3
;! data 0x0 8192 random
;! data 0x2000 0xE000 random
;! data 0x3000 512 zero
;! check 0x0 8192
;! check 0x3000 512
;! resume 200
        crcctx ctx0, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0x100
        li r2, 512
        li r3, 528
        li r4, 0x3000
        li r5, 0x5A5A1234
        vld v1, 0(r0)
        vbcst.32 v9, r5
        vbcst.32 v3, r5
        vbcst.32 v10, r5
; long work in flight in the other slots
        vguard v2, r1, r2, r3, ctx0, 8 | vadd.32 v5, v1, v1
        ccrc r6, r1, r2, ctx0 | vld v6, 64(r0)
        li r8, 65535
        vguard v12, r0, r8, r8, ctx0, 1
        li r8, 65536
        sw r5, 4(r4) | vadd.32 v10, v9, v1 | addi r7, r0, 7 | vguard v3, r0, r8, r8, ctx0, 1
        halt
        .org 200
        sw r7, 8(r4)
        sw r6, 12(r4)
        vst v2, 64(r4)
        vst v3, 128(r4)
        vst v10, 192(r4)
        vguard v11, r1, r2, r3, ctx0, 8
        vst v11, 256(r4)
        vst v6, 320(r4)
        halt
