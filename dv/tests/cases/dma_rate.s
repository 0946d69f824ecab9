; Block transfer throughput with a memory that is always ready: a 32 KB
; read, then a 32 KB write; prints the beats per cycle of each direction
; from its first beat to its last against the target of one
;! mem_profile fast
;! check 0x10000 0x8000
;! host 0x700000000 0x8000 random
;! expect_beat_rate read 1.0
;! expect_beat_rate write 1.0
        li r2, 0x0
        li r3, 0x7
        li r4, 0x10000
        li r5, 0x8000
        dmrd t0, r2, r4, r5
        dmwait r6, t0
        li r7, 0x0
        li r8, 0x8
        dmwr t1, r7, r4, r5
        dmwait r9, t1
        halt
