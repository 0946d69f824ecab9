; Divergent branches with 0, 1 and 16 lanes active, any-lane and all-lane forms
;! data 0x0 256 random
;! data 0x2000 512 zero
;! check 0x2000 512
        li r4, 0x2000
        li r1, 0xFFFF
        li r2, 0x0001
        li r3, 0x8421
        msetl m1, r1
        msetl m2, r3
        vxor.32 v10, v10, v10
        vld v1, 0(r0)
; all lanes masked off: neither path runs, execution goes to the join
        exsetr r0
        dbany.t m1, taken0
        addi r10, r10, 1 | vaddi.32 v10, v10, 1
taken0: addi r11, r11, 1 | vaddi.32 v10, v10, 2
join0:  addi r12, r12, 1
        dball m1, taken1
        addi r13, r13, 1
taken1: addi r14, r14, 1
        exget r15
; one lane active
        exsetr r2
        dbany m2, taken2
        addi r16, r16, 1 | vaddi.32 v10, v10, 4
        jmp join2
taken2: addi r17, r17, 1 | vaddi.32 v10, v10, 8
join2:  dball m0, taken3
        addi r18, r18, 1
taken3: exget r19
; sixteen lanes active, splitting and not splitting
        exsetr r1
        dbany m2, taken4
        addi r20, r20, 1 | vaddi.32 v10, v10, 16
        jmp join4
taken4: addi r21, r21, 1 | vaddi.32 v10, v10, 17
join4:  dball m1, taken5
        addi r22, r22, 1
        jmp join5
taken5: addi r23, r23, 1 | vaddi.32 v10, v10, 19
join5:  dball m2, taken6
        addi r24, r24, 1 | vsub.32 v10, v10, v1
        jmp join6
taken6: addi r25, r25, 1 | vadd.32 v10, v10, v1
join6:  dbany m0, taken7
        addi r26, r26, 1
taken7: exget r27
        vst v10, 0(r4)
; a mask branch and a divergent branch with EXEC zero inside a divergent path
        dbany m2, inner
        jmp done
inner:  exsetr r0
        bany.t m1, skip
        addi r28, r28, 1
skip:   dbany m1, skip2
        addi r29, r29, 1
skip2:  vaddi.32 v10, v10, 1
done:   exget r30
        vst v10, 64(r4)
        halt
