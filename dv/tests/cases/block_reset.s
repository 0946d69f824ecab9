; A long loop without stores, cut by rst_n, then run again from PC 0
;! scenario block_reset
;! data 0x0 1024 random
;! data 0x2000 256 zero
;! check 0x2000 256
;! reset_after 150
        li r1, 0x40
        vld v1, 0(r0)
        vld v2, 64(r0)
        loopi 200, body
        lw r2, 0(r1)
        add r3, r3, r2
        vadd.32 v1, v1, v2
        vcmp.ltu.8 m1, v1, v2
body:   addi r4, r4, 1
        li r5, 0x2000
        sw r3, 0(r5)
        vst v1, 64(r5)
        exget r6
        halt
