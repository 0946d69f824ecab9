; EXEC and mask branches, including a branch with all lanes masked off
;! data 0x0 256 random
;! expect halt
        vld v1, 0(r0)
        vld v2, 64(r0)
        viota.32 v3
        vcmp.lt.32 m1, v3, v3
        vcmp.eq.32 m2, v3, v3
        li r1, 0x00FF
        msetl m3, r1
        mgetl r2, m3
        exget r3
        bany m1, no1
        addi r10, r10, 1
no1:    bany.t m2, yes1
        addi r10, r10, 2
yes1:   ball m2, yes2
        addi r10, r10, 4
yes2:   ball.t m3, no2
        addi r10, r10, 8
no2:    bany m3, yes3
        addi r10, r10, 16
; restrict EXEC to the low lanes, where m3 is all ones
yes3:   exset m3
        exget r4
        ball m3, yes4
        addi r10, r10, 32
yes4:   li r5, 0xF0F0
        exsetr r5
        exget r6
        vadd.32 v4, v1, v2
        bany m3, yes5
        addi r10, r10, 64
; all lanes masked off: bany is not taken and ball is taken
yes5:   exsetr r0
        exget r7
        vadd.8 v1, v1, v2
        bany.t m2, bad
        ball m1, all_off
        addi r10, r10, 128
bad:    addi r10, r10, 1000
all_off: ball.t m1, all_off2
        addi r10, r10, 256
all_off2: li r8, 0xFFFF
        exsetr r8
        vsub.32 v5, v1, v2
        exset m1
        ball m2, all_off3
all_off3: exset m2
        exget r9
        halt
