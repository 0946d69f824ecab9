; COMMAND comes before RANGE when one block command breaks both rules
;! data 0x0 0x100 random
;! expect fault COMMAND 1
        li r2, 0x0
        li r3, 0x4
        li r4, 0x3ffff
        li r5, 0x10001
        dmrd t0, r2, r4, r5
        halt
