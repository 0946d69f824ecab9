; Immediate forms at the field limits
;! expect halt
        li r1, 0x12345678
        addi r2, r1, -32768
        addi r3, r1, 32767
        andi r4, r1, 0xFFFF
        andi r5, r1, 0
        ori r6, r1, 0x8001
        xori r7, r1, 0xFFFF
        slli r8, r1, 31
        srli r9, r1, 31
        srai r10, r2, 17
        li r11, -1
        srai r12, r11, 31
        srli r13, r11, 0
        slti r14, r11, 0
        slti r15, r1, -1
        sltiu r16, r11, -1
        sltiu r17, r1, -1
        sltiu r18, r0, 1
        lui r19, 0xFFFF
        lui r20, 0
        addi r21, r0, -1
        lui r22, 0x8000
        slli r23, r22, 1
        srai r24, r22, 4
        ori r25, r0, 0xFFFF
        xori r26, r25, 0xAAAA
        addi r27, r27, 1
        addi r27, r27, 1
        addi r27, r27, 1
        halt
