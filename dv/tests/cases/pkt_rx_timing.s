; rxstat and rxmeta before tlast, after tlast and after the release of a frame
; that arrives slowly; r7 holds the tlast bit seen before tlast, r8 and r13
; the status and metadata read after the release
;! frame 4000 meta=0x1234567890ABCDEF
;! rx_valid_pct 10
;! expect_sreg 7 0
;! expect_sreg 8 0
;! expect_sreg 13 0
        li r1, 0x1
        msetl m1, r1
spin:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, spin
        rxstat v2, v1, m1
        rxmeta v3, v1, 1, m1
        vext r6, v2, 0
        srli r7, r6, 31
; wait for tlast, then send the frame whole and release it
wait:   rxstat v2, v1, m1
        vext r6, v2, 0
        bge r6, r0, wait
        rxmeta v3, v1, 0, m1
        li r3, 0x03FFFFFF
        vbcst.32 v20, r3
        li r4, 0x28000000
        vbcst.32 v21, r4
        vand.32 v4, v1, v20, m1
        vor.32 v4, v4, v21, m1
        vbcst.32 v5, r0
        txpush v4, v5, m1
        loopi 3000, pause
pause:  nop
        rxstat v6, v1, m1
        rxmeta v7, v1, 1, m1
        vext r8, v6, 0
        vext r13, v7, 0
        halt
