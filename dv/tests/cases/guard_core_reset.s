; Long guards cut by a core reset, then the program again from PC 0
;! scenario core_reset
;! data 0x0 0x9000 random
;! data 0x18000 0x400 zero
;! check 0x18000 0x400
;! reset_after 400
        crcctx ctx0, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        li r9, 0x18000
        li r1, 0x40
        li r2, 4096
        li r3, 4112
        li r4, 512
        li r5, 528
        loopi 6, rounds
        vguard v1, r1, r2, r3, ctx0, 8
        vguard v2, r1, r4, r5, ctx0, 8
        vadd.32 v3, v1, v2
rounds: vst v3, 0(r9) | addi r9, r9, 64
        halt
