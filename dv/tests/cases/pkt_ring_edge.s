; Placement at the end of the ring: frame 16 starts exactly 9,216 bytes before
; the ring's end and fills it to its last byte, frame 17 wraps to the ring base
; plus its skew, and on the second lap frame 33 would start 9,208 bytes before
; the end and wraps too; every frame is forwarded with a new FCS and released
;! frame 7800 count=15
;! frame 2902
;! frame 9216
;! frame 60
;! frame 7904 count=14
;! frame 9176
;! frame 100
;! frame 60
        li r20, 35
        li r1, 0x1
        msetl m1, r1
        li r2, 0x03FFFFFF
        vbcst.32 v20, r2
        li r3, 0x34000000
        vbcst.32 v21, r3
        vbcst.32 v22, r0
spin:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, spin
        vand.32 v2, v1, v20, m1
        vor.32 v2, v2, v21, m1
        txpush v2, v22, m1
        addi r20, r20, -1
        bne r20, r0, spin
        halt
