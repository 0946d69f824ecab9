; Vector loads, masks, two CRC contexts and a one-pass loop around a vector load: the prologue of random_field_17, cut down
;! data 0x0 8192 random
;! data 0x8000 4096 zero
;! check 0x8000 4096
;! expect halt
        vld v1, 64(r1)
        vld v2, 128(r1)
        vld v3, 192(r1)
        vld v4, 256(r1)
        vld v5, 320(r1)
        vld v6, 384(r1)
        vld v7, 448(r1)
        vld v9, 576(r1)
        vld v10, 640(r1)
        vld v11, 704(r1)
        vld v12, 768(r1)
        vld v13, 832(r1)
        vld v14, 896(r1)
        vld v15, 960(r1)
        vld v21, 1344(r1)
        vld v30, 1920(r1)
        vcmp.ltu.16 m1, v1, v9
        vcmp.lt.16 m2, v2, v10
        vcmp.lt.8 m3, v3, v11
        vcmp.leu.32 m4, v4, v12
        vcmp.ltu.32 m5, v5, v13
        vcmp.lt.8 m6, v6, v14
        vcmp.eq.8 m7, v7, v15
        vandi.32 v31, v30, 31
        vslli.32 v31, v31, 7
        li r6, 0x8078
        vbcst.32 v30, r6
        vsrli.32 v29, v31, 1
        vadd.32 v30, v30, v29
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        crcctx ctx1, 16, 0x1021, 0xFFFF, 0, 0, r20, r21
        li r3, 393
        li r4, 429
        nop
        loopi 1, l1
        vld v1, 0(r2)
l1:     nop
        halt
