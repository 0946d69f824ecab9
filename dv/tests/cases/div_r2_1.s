; R2-1: if (a) { if (b) Y else Z } else X with every path joining at R, each lane records its path
;! data 0x0 512 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r1, 0x00FF
        li r2, 0x0F0F
        li r4, 0x2000
        msetl m1, r1
        msetl m2, r2
        vxor.32 v10, v10, v10
        vxor.32 v11, v11, v11
        vld v1, 0(r0)
        exget r5
; both branches name R as their join
outer:  dbany m1, then
        vori.32 v10, v10, 4 | addi r10, r10, 1
        jmp join_r
then:   dball.t m2, path_y
        vori.32 v10, v10, 2 | addi r11, r11, 1
        jmp join_r
path_y: vori.32 v10, v10, 1 | addi r12, r12, 1
join_r: vori.32 v10, v10, 8 | exget r6
        vst v10, 0(r4)
; if (a) { if (b) Y } else X: the inner branch targets the join and parks
        li r2, 0xF0F0
        msetl m3, r2
outer2: dball m1, then2
        vaddi.32 v11, v11, 4 | vst v1, 192(r4)
        vadd.32 v1, v1, v1
        jmp join2
then2:  dbany m3, join2
        vaddi.32 v11, v11, 1
        vsub.32 v1, v1, v10
join2:  vaddi.32 v11, v11, 8 | exget r7
        vst v11, 64(r4)
        vst v1, 128(r4)
        halt
