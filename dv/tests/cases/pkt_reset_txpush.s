; txpush as the first bundle after a core reset, with no active lane since
; m1 is zero after the reset, then a push that sends nothing (end kind 3,
; no release), then the two frames echoed whole and released as they arrive
;! frame 130 meta=0x1111222233334440
;! frame 64 meta=0x5555666677778880
        txpush v0, v0, m1
        li r1, 0x1
        msetl m1, r1
        li r2, 0x0C000000
        vbcst.32 v6, r2
        vbcst.32 v5, r0
        txpush v6, v5, m1
        li r3, 0x03FFFFFF
        vbcst.32 v20, r3
        li r4, 0x28000000
        vbcst.32 v21, r4
        li r9, 2
next:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, next
        vand.32 v4, v1, v20, m1
        vor.32 v4, v4, v21, m1
        txpush v4, v5, m1
        addi r9, r9, -1
        bne r9, r0, next
        halt
