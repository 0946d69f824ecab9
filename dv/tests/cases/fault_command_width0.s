; CRC on a context that was never loaded, whose width is zero
;! expect fault COMMAND 3
;! data 0x0 256 random
        li r1, 0x40
        li r2, 64
        addi r3, r0, 7
        ccrc r4, r1, r2, ctx3
        addi r5, r0, 9
        halt
