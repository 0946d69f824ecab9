; A 16-lane table read with a memory that is always ready: prints the
; cycles from its first lane request to its last against about 16
;! mem_profile fast
;! data 0x10000 0x800 zero
;! check 0x10000 0x800
;! host 0x800000000 0x10100 random
;! expect_read_span 16
        viota.32 v1
        vslli.32 v2, v1, 12
        vaddi.32 v2, v2, 9
        vslli.32 v3, v1, 7
        li r6, 0x10003
        vbcst.32 v4, r6
        vadd.32 v3, v3, v4
        li r2, 0x0
        li r3, 0x8
        dmtrd t0, r2, v2, v3
        dmwait r7, t0
        halt
