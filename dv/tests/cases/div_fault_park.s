; A fault in slot 1 beside a divergent branch that would park lanes leaves the top entry's restore mask unchanged
;! expect fault MISALIGNED 1
;! resume 200
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        li r1, 0x00FF
        li r2, 0x0F0F
        msetl m1, r1
        msetl m2, r2
        vld v1, 0(r0)
        exsetr r1
outer:  dbany m2, then
        vaddi.32 v1, v1, 4
        jmp join
then:   li r3, 0x0110
        exsetr r3
; lane 8 would be parked into the outer entry, whose restore mask lacks it
        dbany m2, join | lw r5, 2(r4)
        vaddi.32 v1, v1, 2
join:   exget r6
        vst v1, 0(r4)
        halt
        .org 200
        exget r7 | vaddi.32 v1, v1, 1
        vst v1, 64(r4)
        halt
