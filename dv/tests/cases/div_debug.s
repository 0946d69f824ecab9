; Debug read and write of the divergence stack while halted at depth two
;! scenario div_debug
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        li r1, 0xF0FF
        li r2, 0x0F0F
        msetl m1, r1
        msetl m2, r2
        vld v1, 0(r0)
        vxor.32 v10, v10, v10
; the halt inside the paths ends them for the join analysis, so joins are named
outer:  dbany m1, then, join_r
        vori.32 v10, v10, 4
        jmp join_r
then:   dball m2, path_y, join_r
        vori.32 v10, v10, 2
        jmp join_r
path_y: vori.32 v10, v10, 1 | exget r5
        halt
        vadd.32 v10, v10, v1
join_r: vaddi.32 v10, v10, 8 | exget r6
        vst v10, 0(r4)
        halt
