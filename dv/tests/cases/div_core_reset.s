; A core reset in the middle of a per-lane loop, then RUN in the first cycle after it
;! scenario core_reset_div
;! reset_after 200
;! data 0x0 1024 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        li r1, 0x6699
        msetl m3, r1
        vld v2, 0(r0)
        vandi.32 v2, v2, 15
        vaddi.32 v2, v2, 1
        vxor.32 v1, v1, v1
        vxor.32 v4, v4, v4
        loopi 20, rounds
outer:  dbany m3, then
        vaddi.32 v4, v4, 1
        jmp rounds
then:   vxor.32 v1, v1, v1
walk:   vaddi.32 v1, v1, 1
        vcmp.ltu.32 m1, v1, v2
        vadd.32 v4, v4, v1
back:   dball m1, walk
rounds: addi r5, r5, 1
        exget r6
        vst v4, 0(r4)
        halt
