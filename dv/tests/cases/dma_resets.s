; Core reset and rst_n, each with read and write bursts open, each followed
; by an access in the first cycle after it; after the core reset the
; program's second bundle asks for a read while old responses still drain
;! scenario dma_resets
;! mem_profile slow
;! reset_after 400
;! data 0x0 0x10000 random
;! check 0x0 0x4000
;! check 0x10000 0x8000
;! host 0x0 0x4000 random
;! host 0xa00000000 0x8000 random
        li r5, 0x4000
        dmrd t0, r0, r0, r5
        li r2, 0x0
        li r3, 0x9
        dmwr t1, r2, r5, r5
        li r8, 0x4000
        li r9, 0x9
        li r4, 0x8000
        dmwr t2, r8, r4, r5
        li r10, 0x0
        li r11, 0xa
        li r12, 0x10000
        dmrd t3, r10, r12, r5
        li r13, 0x4000
        li r14, 0xa
        li r15, 0x14000
        dmrd t4, r13, r15, r5
        li r16, 0x8000
        li r17, 0x9
        li r18, 0xc000
        dmwr t5, r16, r18, r5
        dmwait r20, t0
        dmwait r21, t1
        dmwait r22, t2
        dmwait r23, t3
        dmwait r24, t4
        dmwait r25, t5
        halt
