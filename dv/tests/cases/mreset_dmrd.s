; Block read of 4,064 bytes from a host address inside a beat, four bursts,
; cut by core resets in the cycles after the command commits
;! sweep 0 24
;! data 0x20000 0x1000 zero
;! check 0x20000 0x1000
;! host 0x700000000 0x1000 random
        li r4, 0x10
        li r5, 0x7
        li r6, 0x20000
        li r7, 0xfe0
        dmrd t0, r4, r6, r7
        dmwait r20, t0
        halt
