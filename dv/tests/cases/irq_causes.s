; Rings the host doorbell and halts, so that the doorbell and halt causes are set
;! data 0x0 64 random
;! check 0x0 64
        li r1, 5
        lw r2, 0(r0)
        dbset r1
        sw r2, 8(r0)
        halt
