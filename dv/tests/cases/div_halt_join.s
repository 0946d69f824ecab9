; A halt whose next bundle is a reconvergence PC stops before the switch and the pops there
;! scenario halts
;! halts 3
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        li r1, 0x00FF
        li r2, 0x0F0F
        msetl m1, r1
        msetl m2, r2
        vld v1, 0(r0)
; the halts end paths for the join analysis, so the joins are named
outer:  dbany m1, then, join_r
        vaddi.32 v1, v1, 4 | halt
        jmp join_r
then:   dball m2, path_y, join_r
        vaddi.32 v1, v1, 2
        jmp join_r
path_y: vaddi.32 v1, v1, 1 | halt
join_r: vaddi.32 v1, v1, 8 | exget r6
        vst v1, 0(r4)
        halt
