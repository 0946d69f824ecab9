; A divergent branch hinted to the outer join pushes an entry with another join, so fetch
; must not switch to the outer entry's second path when it fetches the outer join
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r1, 0x00FF
        li r2, 0x0F0F
        li r4, 0x2000
        msetl m1, r1
        msetl m2, r2
        vxor.32 v10, v10, v10
outer:  dbany m1, then, join_r
        vori.32 v10, v10, 4 | addi r10, r10, 1
        jmp join_r
; the join named here is the fall-through, so the push has no second path
then:   dbany.t m2, join_r, inner_x
inner_x: vori.32 v10, v10, 2 | addi r11, r11, 1
        jmp done
join_r: vori.32 v10, v10, 8 | exget r6
        vst v10, 0(r4)
        exget r7
done:   vst v10, 64(r4)
        exget r8
        halt
