; Program for single-stepping: loops, a taken branch, a load, vector work and a CRC
;! data 0x0 512 random
;! data 0x2000 64 zero
;! check 0x2000 64
;! steps 400
        li r1, 0x40
        li r5, 0x2000
        loopi 3, outer
        loopi 2, inner
        addi r2, r2, 1
inner:  lw r3, 0(r1)
        add r4, r4, r3
outer:  addi r1, r1, 4
        vld v1, 0(r0)
        vadd.8 v2, v1, v1
        vst v2, 0(r5)
        bne.t r4, r0, taken
        addi r6, r6, 1
taken:  li r7, 64
        vcupd v2, v1
        vext r8, v2, 5
        add r9, r8, r8
        halt
