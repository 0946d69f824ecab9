; rx queue full: 70 frames are offered and the program pops none at first.
; Ingress takes 64 and holds the 65th while 64 frames are held, even once all
; 64 are popped (r6 is the rxpop after that); a drop of frames 0 to 63 lets
; the last six in, and they are sent with new FCSs and released.
;! frame 60 meta=0x100 count=70
;! tx_ready_pct 100
;! expect_sreg 6 0
        li r3, 0x03FFFFFF
        li r1, 0x1
        msetl m1, r1
        loopi 1500, pause
pause:  nop
        rxpop v1
        rxpop v2
        rxpop v3
        rxpop v4
        loopi 500, pause2
pause2: nop
        rxpop v5, m1
        vext r6, v5, 0
; drop through frame 63, the last lane of v4
        li r4, 0x00FC0000
        vbcst.32 v10, r4
        li r5, 0x2C000000
        vbcst.32 v11, r5
        vor.32 v10, v10, v11
        vbcst.32 v12, r0
        txpush v10, v12, m1
; pop the six frames left, send them and release them
        li r7, 6
        vbcst.32 v20, r3
        li r8, 0x34000000
        vbcst.32 v21, r8
spin:   rxpop v6, m1
        vext r9, v6, 0
        beq r9, r0, spin
        vand.32 v7, v6, v20, m1
        vor.32 v7, v7, v21, m1
        txpush v7, v12, m1
        addi r7, r7, -1
        bne r7, r0, spin
        halt
