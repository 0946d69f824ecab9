; Field extract whose lane 9 reaches one byte past the memory, after an insert that ends on the last byte
;! expect fault RANGE 1
;! data 0x0 4096 random
;! data 0x3FF00 256 random
;! check 0x3FF00 256
;! resume 200
        lui r1, 0x4
        addi r1, r1, -5
        li r4, 0x100
        li r2, 0x0200
        msetl m1, r2
        vbcst.32 v1, r1
        vbcst.32 v5, r4
        vsel v1, v1, v5, m1
        vld v2, 0(r0)
        li r3, 0xFDFF
        msetl m2, r3
        vins v2, v1, 8, 32, m1
        vxtr v3, v1, 9, 32, m2
        vxtr v3, v1, 9, 32, m1
        halt
        .org 200
        vxtr v4, v1, 8, 32
        halt
