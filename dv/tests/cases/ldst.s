; Scalar loads and stores of every size and sign
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r1, 0x2000
        lb r2, 0(r0)
        lb r3, 7(r0)
        lbu r4, 7(r0)
        lbu r5, 255(r0)
        lh r6, 2(r0)
        lh r7, 130(r0)
        lhu r8, 130(r0)
        lhu r9, 254(r0)
        lw r10, 4(r0)
        lw r11, 252(r0)
        li r12, 0x80
        lw r13, -4(r12)
        lb r14, -1(r12)
        sb r10, 0(r1)
        sb r11, 3(r1)
        sh r10, 6(r1)
        sh r11, 10(r1)
        sw r10, 12(r1)
        sw r11, 252(r1)
        sw r0, 16(r1)
; store then load of the same word, and loads of partly stored words
        sw r7, 32(r1)
        lw r15, 32(r1)
        sb r3, 33(r1)
        lw r16, 32(r1)
        lhu r17, 32(r1)
        lb r18, 33(r1)
        sh r6, 34(r1)
        lw r19, 32(r1) | addi r20, r19, 1
        add r21, r19, r16
; load and store in every alignment the size allows
        li r22, 0x2040
        loopi 16, walk_end
        lbu r23, 0(r12)
        sb r23, 0(r22)
        addi r12, r12, 1
walk_end: addi r22, r22, 3
        halt
