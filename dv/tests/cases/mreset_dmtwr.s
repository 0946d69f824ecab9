; Table write of 16 lanes 1 KB apart, each lane two beats, cut by core
; resets in the cycles after the command commits
;! sweep 0 24
;! data 0x20000 0x400 random
;! check 0x20000 0x400
;! host 0x700000000 0x4000 zero
        viota.32 v1
        li r4, 0x0
        li r5, 0x7
        li r6, 0x20000
        vbcst.32 v30, r6
        vslli.32 v2, v1, 10
        vaddi.32 v2, v2, 8
        vslli.32 v3, v1, 6
        vadd.32 v3, v3, v30
        dmtwr t0, r4, v2, v3
        dmwait r20, t0
        halt
