; Block commands across 1 KB and 4 KB host boundaries, across a 4 GB boundary,
; ending at the top of the 64-bit space, and of the longest length
;! data 0x0 0x10000 random
;! data 0x10000 0x1000 zero
;! check 0x10000 0x1000
;! check 0x20001 0xffff
;! host 0x1fffff000 0x2000 random
;! host 0xfffffffffffff000 0x1000 random
;! host 0x300000000 0x10100 random
        li r3, 0x1
; reads: across 4 GB and 4 KB, across 1 KB only, to the top of the space
        li r2, 0xffffff10
        li r4, 0x10003
        li r5, 0x300
        dmrd t0, r2, r4, r5
        li r6, 0xfffffbf0
        li r7, 0x1
        li r8, 0x10405
        li r9, 100
        dmrd t1, r6, r8, r9
        li r10, 0xffffff00
        li r11, 0xffffffff
        li r12, 0x10800
        li r13, 256
        dmrd t2, r10, r12, r13
; the longest block, unaligned on both sides
        li r14, 0x21
        li r15, 0x3
        li r16, 0x20001
        li r17, 0xffff
        dmrd t3, r14, r16, r17
; writes: across 4 KB, ending at the top of the space, the longest block,
; exactly one 1 KB burst and one beat more
        li r18, 0xff0
        li r19, 0x4
        li r20, 0x33
        dmwr t4, r18, r20, r5
; the read of the top page must finish before the write to it
        dmwait r30, t2
        li r21, 0xffffffc1
        li r22, 0xffffffff
        li r23, 0x100
        li r24, 63
        dmwr t5, r21, r23, r24
        li r25, 0x7
        li r26, 0x5
        dmwr t6, r25, r0, r17
        li r27, 0x400
        li r28, 0x6
        li r29, 1088
        dmwr t7, r27, r0, r29
        dmwait r1, t0
        dmwait r2, t1
        dmwait r3, t2
        dmwait r4, t3
        dmwait r5, t4
        dmwait r6, t5
        dmwait r7, t6
        dmwait r8, t7
; read back what the first reads wrote
        li r9, 0x10003
        lw r10, 0x2fd(r9)
        vld v1, 0(r9)
        halt
