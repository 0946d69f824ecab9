; COMMAND for a DMA command with ra = r31, after a command that completes
;! data 0x10000 0x100 zero
;! check 0x10000 0x100
;! host 0x100000000 0x100 random
;! expect fault COMMAND 1
        li r2, 0x10
        li r3, 0x1
        li r4, 0x10000
        li r5, 0x80
        dmrd t0, r2, r4, r5
        dmwait r6, t0
        li r31, 0x20
        dmwr t1, r31, r4, r5
        halt
