; A per-lane loop whose join is the last bundle of a hardware loop around it, then a store
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        vld v2, 0(r0)
        vandi.32 v2, v2, 15
        vaddi.32 v2, v2, 1
        loopi 4, rounds
        vxor.32 v1, v1, v1
walk:   vaddi.32 v1, v1, 1
        vcmp.ltu.32 m1, v1, v2
back:   dball m1, walk
rounds: addi r5, r5, 1
        exget r6
        vst v1, 0(r4)
        halt
