; Breakpoints at a reconvergence PC and at the start of a second path
;! scenario breakpoint
;! bp 0 14
;! bp 1 8
;! bp_hits 6
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        li r1, 0x00FF
        li r2, 0x0F0F
        msetl m1, r1
        msetl m2, r2
        vxor.32 v10, v10, v10
        loopi 2, last
outer:  dbany m1, then
else:   vori.32 v10, v10, 4
        jmp join_r
then:   dball m2, path_y
        vori.32 v10, v10, 2
        jmp join_r
path_y: vori.32 v10, v10, 1
join_r: vaddi.32 v10, v10, 8 | exget r6
last:   vst v10, 0(r4) | addi r7, r7, 1
        halt
