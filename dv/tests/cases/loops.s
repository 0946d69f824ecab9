; Hardware loops: nesting, counts from registers, zero counts, lbrk, hinted and mispredicted branches inside
;! expect halt
        li r1, 3
        li r2, 0
        li r3, 1
; outer 4 times, inner 3 times, with a branch going both ways inside
        loopi 4, outer_end
        loop r1, inner_end
        addi r10, r10, 1
        andi r11, r10, 1
        beq.t r11, r0, skip
        addi r12, r12, 1
skip:   bne r11, r0, skip2
        addi r13, r13, 1
skip2:  nop
inner_end: addi r14, r14, 1
outer_end: addi r15, r15, 1
; zero counts skip the body
        loop r2, zero_end
        addi r16, r16, 1
zero_end: addi r16, r16, 2
        loopi 0, zero2_end
zero2_end: addi r17, r17, 1
        addi r17, r17, 5
; count of one and a single-bundle body
        loop r3, one_end
one_end: addi r18, r18, 1
        loopi 7, single_end
single_end: addi r19, r19, 2
; lbrk leaves the inner loop, lbrk with none active does nothing
        lbrk
        loopi 10, brk_end
        addi r20, r20, 1
        li r21, 4
        bne.t r20, r21, brk_end
        lbrk
        jmp after_brk
brk_end: addi r22, r22, 1
after_brk: addi r23, r23, 1
; a branch leaves the body, the loop stays active until lbrk
        loopi 5, leave_end
        addi r24, r24, 1
        jmp outside
leave_end: addi r25, r25, 1
outside: lbrk
        addi r26, r26, 1
; nested loop whose inner end is just before the outer end
        loopi 3, n_outer
        loopi 2, n_inner
n_inner: addi r27, r27, 1
n_outer: addi r28, r28, 1
; loop-end bundle taken as a mispredicted branch target
        loopi 3, mp_end
        bne r0, r3, mp_end
        addi r29, r29, 100
mp_end: addi r29, r29, 1
        halt
