; Byte funnel shifts at all 64 shift counts, with and without a mask
;! data 0x0 256 random
        vld v1, 0(r0)
        vld v2, 64(r0)
        vld v3, 128(r0)
        vcmp.ltu.8 m1, v1, v3
        li r1, 0
        loopi 64, sweep_end
        vfsh v4, v1, v2, r1
        vfsh v5, v2, v1, r1, m1
sweep_end: addi r1, r1, 1
        li r2, 0x7C1
        vfsh v6, v1, v2, r2
        vfshi v7, v1, v2, 0
        vfshi v8, v1, v2, 1
        vfshi v9, v1, v2, 31
        vfshi v10, v1, v2, 63, m1
        li r3, 0x3333
        exsetr r3
        vfshi v11, v1, v2, 17
        vfsh v12, v2, v3, r1
        li r4, 0xFFFF
        exsetr r4
        halt
