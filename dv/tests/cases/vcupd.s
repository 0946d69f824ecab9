; Incremental checksum update on 16 lanes
;! data 0x0 256 random
        vld v1, 0(r0)
        vld v2, 64(r0)
        vld v3, 128(r0)
        vcmp.ltu.32 m1, v1, v2
        vcupd v1, v2
        vcupd v3, v2, m1
        vcupd v1, v3
        li r1, 0x0F0F
        exsetr r1
        vcupd v2, v1
        li r2, 0xFFFF
        exsetr r2
        vsub.32 v4, v4, v4
        vcupd v4, v4
        vcupd v1, v2 | vadd.32 v5, v1, v2
        vadd.32 v6, v1, v2
        halt
