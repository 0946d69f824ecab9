; Tag waits: a never-used tag, a command on a pending tag waits for it,
; dmwait results feed the next bundle, r0 as the result, and loads, gathers
; and a checksum of a destination after its dmwait see the new bytes
;! mem_profile slow
;! data 0x0 0x1000 random
;! data 0x10000 0x3000 zero
;! check 0x10000 0x3000
;! host 0x500000000 0x4000 random
        dmwait r1, t5
        li r2, 0x10
        li r3, 0x5
        li r4, 0x10003
        li r5, 0x1000
; two reads on one tag to the same bytes: the second waits in ID for the
; first, so its data is what remains
        dmrd t1, r2, r4, r5
        li r24, 0x2001
        li r25, 0x5
        dmrd t1, r24, r4, r5
        dmwait r8, t1
        addi r9, r8, 7
        lw r10, 0xfd(r4)
        lbu r11, 0(r4)
        li r12, 0x11000
        vld v1, 0x103(r12)
; two writes on one tag to the same host bytes, then dmwait into r0
        li r13, 0x3000
        dmwr t2, r13, r4, r5
        dmwr t2, r13, r0, r5
        dmwait r0, t2
        dmwait r14, t2
; reading a destination right after dmwait, eight tags at once
        viota.32 v2
        vslli.32 v3, v2, 8
        li r15, 0x12100
        vbcst.32 v4, r15
        vadd.32 v4, v4, v3
        li r16, 0x20
        li r26, 0x12140
        dmrd t0, r2, r26, r16
        dmtrd t3, r2, v3, v4
        vaddi.32 v9, v4, 31
        vaddi.32 v9, v9, 31
        vaddi.32 v9, v9, 31
        vaddi.32 v9, v9, 31
        vaddi.32 v9, v9, 4
        dmtrd t4, r24, v3, v9
        dmwait r17, t3
        dmwait r18, t4
        dmwait r19, t0
        csum r27, r4, r5, r0
        vldg v5, r0, v4
        vldg v10, r0, v9
        lw r20, 0(r26)
        halt
