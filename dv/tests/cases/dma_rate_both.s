; Block read and block write at once with a memory that is always ready:
; each direction must move one beat per cycle from its first beat to its last
;! mem_profile fast
;! data 0x0 0x8000 random
;! check 0x10000 0x8000
;! host 0x700000000 0x8000 random
;! expect_beat_rate read 1.0
;! expect_beat_rate write 1.0
        li r2, 0x0
        li r3, 0x7
        li r4, 0x10000
        li r5, 0x8000
        li r7, 0x0
        li r8, 0x8
        dmrd t0, r2, r4, r5
        dmwr t1, r7, r0, r5
        dmwait r6, t0
        dmwait r9, t1
        halt
