; Short guards back to back beside vcupd, cut by a core reset, then the program again from PC 0
;! scenario core_reset
;! data 0x0 0x1000 random
;! data 0x18000 0x400 zero
;! check 0x18000 0x400
;! reset_after 187
        crcctx ctx1, 16, 0x8BB7, 0, 0, 0, r20, r21
        li r9, 0x18000
        li r1, 0x13
        li r2, 60
        li r3, 70
        vld v10, 0(r0)
        vld v11, 64(r0)
        loopi 200, rounds
        vguard v1, r1, r2, r3, ctx1, 3
        vcupd v10, v11
        vguard v2, r1, r2, r3, ctx1, 8
        vcupd v11, v10
rounds: vadd.32 v3, v1, v2
        vst v3, 0(r9)
        vst v10, 64(r9)
        vst v11, 128(r9)
        halt
