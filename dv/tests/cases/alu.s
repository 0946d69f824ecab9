; Scalar ALU functions on mixed operands
;! expect halt
        li r1, 0x7FFFFFFF
        li r2, 0x80000001
        li r3, -5
        li r4, 37
        add r5, r1, r2
        li r6, 3
        sub r7, r1, r2
        and r8, r2, r3
        or r9, r2, r3
        xor r10, r1, r3
        sll r11, r3, r4
        srl r12, r3, r4
        sra r13, r3, r4
        slt r14, r3, r6
        sltu r15, r3, r6
        min r16, r2, r3
        max r17, r2, r3
        minu r18, r2, r3
        maxu r19, r2, r3
        add r0, r1, r1
        add r20, r5, r7
        sub r21, r5, r7
        sll r22, r1, r0
        sra r23, r2, r6
        srl r24, r2, r6
        slt r25, r6, r3
        sltu r26, r6, r3
        min r27, r0, r3
        max r28, r0, r3
        minu r29, r0, r3
        maxu r30, r0, r3
        xor r31, r31, r31
        sub r1, r0, r1
        halt
