; Runs until the host rings doorbell bit 0, then halts
;! data 0x0 256 random
        li r3, 1
spin:   dbrd r1
        addi r4, r4, 1
        and r2, r1, r3
        beq.t r2, r0, spin
        dbclr r2
        halt
