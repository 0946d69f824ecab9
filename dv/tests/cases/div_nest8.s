; Eight nested if-else regions, each splitting off one lane, a breakpoint at depth eight
;! scenario breakpoint
;! bp 0 43
;! bp_hits 1
;! min_depth 8
;! data 0x0 512 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        vld v1, 0(r0)
        vxor.32 v10, v10, v10
        li r11, 0xfffe
        li r12, 0xfffc
        li r13, 0xfff8
        li r14, 0xfff0
        li r15, 0xffe0
        li r16, 0xffc0
        li r17, 0xff80
        li r18, 0xff00
        msetl m1, r11
d1:     dbany m1, t1
        vaddi.32 v10, v10, 1 | addi r1, r1, 1
        jmp j1
t1:
        msetl m2, r12
d2:     dball m2, t2
        vaddi.32 v10, v10, 2 | addi r2, r2, 1
        jmp j2
t2:
        msetl m3, r13
d3:     dbany m3, t3
        vaddi.32 v10, v10, 3 | addi r3, r3, 1
        jmp j3
t3:
        msetl m4, r14
d4:     dball m4, t4
        vaddi.32 v10, v10, 4 | addi r4, r4, 1
        jmp j4
t4:
        msetl m5, r15
d5:     dbany m5, t5
        vaddi.32 v10, v10, 5 | addi r5, r5, 1
        jmp j5
t5:
        msetl m6, r16
d6:     dball m6, t6
        vaddi.32 v10, v10, 6 | addi r6, r6, 1
        jmp j6
t6:
        msetl m7, r17
d7:     dbany m7, t7
        vaddi.32 v10, v10, 7 | addi r7, r7, 1
        jmp j7
t7:
        msetl m1, r18
d8:     dball m1, t8
        vaddi.32 v10, v10, 8 | addi r8, r8, 1
        jmp j8
t8:
inner:  exget r9 | vadd.32 v10, v10, v1
j8:     vslli.32 v10, v10, 1
j7:     vslli.32 v10, v10, 1
j6:     vslli.32 v10, v10, 1
j5:     vslli.32 v10, v10, 1
j4:     vslli.32 v10, v10, 1
j3:     vslli.32 v10, v10, 1
j2:     vslli.32 v10, v10, 1
j1:     vslli.32 v10, v10, 1
        exget r19
        vst v10, 0(r4)
        halt
