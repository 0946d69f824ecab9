; Field insert with one active lane beyond the memory: no lane of the bundle writes
;! expect fault RANGE 1
;! data 0x0 4096 random
;! data 0x3000 256 random
;! check 0x3000 256
        li r3, 0x3000
        lui r4, 0x4
        viota.32 v2
        vslli.32 v2, v2, 4
        vbcst.32 v9, r3
        vadd.32 v9, v9, v2
        vld v1, 0(r0)
        li r5, 0x8000
        msetl m1, r5
        vbcst.32 v8, r4
        vsel v9, v8, v9, m1
        vins v1, v9, 0, 32
        halt
