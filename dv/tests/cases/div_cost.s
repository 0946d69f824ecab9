; Cycles of path switches and pops: each may cost at most the one bundle of a mispredicted branch
;! data 0x0 256 random
;! measure if_else 6 10
;! measure_max if_else 6
;! measure nested 12 19
;! measure_max nested 11
;! measure branch_then_switch 21 26
;! measure_max branch_then_switch 6
        li r1, 0x00FF
        li r2, 0x0F0F
        msetl m1, r1
        msetl m2, r2
        nop
        nop
; four bundles, one switch and one pop
a_s:    dbany.t m1, a_then
        addi r10, r10, 1
        jmp a_j
a_then: addi r11, r11, 1
a_j:    addi r12, r12, 1
        nop
; seven bundles, two switches and two pops
b_s:    dbany.t m1, b_then
        addi r13, r13, 1
        jmp b_r
b_then: dball.t m2, b_y
        addi r14, r14, 1
        jmp b_r
b_y:    addi r15, r15, 1
b_r:    addi r16, r16, 1
        nop
; four bundles, and the switch meets a divergent branch in ID
c_s:    dbany.t m1, c_then
        addi r17, r17, 1
        jmp c_j
c_then: dball.t m0, c_j
        addi r18, r18, 1
c_j:    addi r19, r19, 1
        halt
