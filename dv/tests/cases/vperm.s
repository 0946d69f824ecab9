; Select, broadcast, shuffle, compress, iota, lane moves and mask logic
;! data 0x0 512 random
        vld v1, 0(r0)
        vld v2, 64(r0)
        vld v3, 128(r0)
        vld v4, 192(r0)
        vld v5, 256(r0)
        vld v6, 320(r0)
        vcmp.ltu.8 m1, v1, v2
        vcmp.ltu.16 m2, v3, v4
        vcmp.ltu.32 m3, v5, v6
        vsel v7, v1, v2, m1
        vsel v8, v3, v4, m0
        li r1, 0x89ABCDEF
        vbcst.8 v9, r1
        vbcst.16 v10, r1, m1
        vbcst.32 v11, r1, m2
        vshuf.8 v12, v1, v2
        vshuf.16 v13, v3, v4, m3
        vshuf.32 v14, v5, v6, m1
        vcomp.8 v15, v1, m1
        vcomp.16 v16, v3, m2
        vcomp.32 v17, v5, m3
        vcomp.32 v17, v6, m0
        viota.8 v18
        viota.16 v19, m1
        viota.32 v20, m2
        vshuf.8 v21, v1, v18
        vext r2, v1, 0
        vext r3, v1, 15
        vext r4, v17, 7
        mand m4, m1, m2
        mor m5, m1, m3
        mxor m6, m2, m3
        mandn m7, m1, m3
        mnot m4, m4
        mand m0, m1, m2
        msetl m5, r1
        mgetl r5, m5
        mgetl r6, m0
; under a partial EXEC
        li r7, 0x0FF0
        exsetr r7
        vsel v7, v2, v1, m2
        vbcst.8 v9, r7
        vshuf.16 v13, v4, v3
        vcomp.8 v15, v2, m1
        vcomp.16 v16, v4, m0
        viota.32 v20
        mor m6, m1, m2
        msetl m7, r1
        vext r8, v15, 3
        li r9, 0xFFFF
        exsetr r9
        halt
