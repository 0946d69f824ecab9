; Forward frames one at a time, each with a new FCS and a release, until one
; carries metadata 0xE0F; the reset tests run it across a reset in the middle
; of frame 3 and one that starts as frame 6 ends, with frame 7 held back by
; its gap until the reset has begun
;! frame 1000 meta=0x100
;! frame 1000 meta=0x101
;! frame 1000 meta=0x102
;! frame 1000 meta=0x103
;! frame 1000 meta=0x104
;! frame 129 meta=0x105
;! frame 60 meta=0x106 gap=100
;! frame 1000 meta=0x107 gap=12
;! frame 300 meta=0x108
;! frame 1000 meta=0xE0F
;! reset_at 3 5
;! reset_at 6 0
        li r1, 0x1
        msetl m1, r1
        li r2, 0x03FFFFFF
        vbcst.32 v20, r2
        li r3, 0x34000000
        vbcst.32 v21, r3
        vbcst.32 v22, r0 | li r4, 0xE0F
spin:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, spin
        vand.32 v2, v1, v20, m1
        vor.32 v2, v2, v21, m1
        txpush v2, v22, m1
        rxmeta v3, v1, 0, m1
        vext r6, v3, 0
        bne r6, r4, spin
        halt
