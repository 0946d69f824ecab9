; Cut-through of frames 1 to 3 bytes into a beat (DR-01): each frame arrives
; with 30 idle cycles between beats and is queued with end kind 1 as soon as
; rxpop sees it, so egress runs ahead of ingress; no received FCS byte may
; leave as payload
;! frame 129
;! frame 130
;! frame 131
;! frame 193 error
;! frame 1027
;! rx_beat_gap 30
;! tx_ready_pct 100
;! expect_cut_through 5
        li r20, 5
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
