; Block write of a frame still arriving: ingress takes a beat in about one
; cycle of ten, and the program issues a dmwr of the whole 2,999-byte frame as
; soon as rxpop sees its first beat. The DMA reads each beat only once ingress
; has written it, so host memory must hold the frame as the stream offered it.
; r12 records that the frame had no tlast when the command issued.
;! frame 2999 meta=0x31
;! rx_valid_pct 10
;! host 0x600000000 0x1000 zero
;! expect_sreg 11 0
;! expect_sreg 12 0
        li r1, 0x1
        msetl m1, r1
        li r2, 0x0
        li r3, 0x6
        li r4, 0x3FFFF
        li r10, 2999
spin:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, spin
        and r7, r5, r4
        dmwr t0, r2, r7, r10
        rxstat v3, v1, m1
        vext r12, v3, 0
        srli r12, r12, 31
        dmwait r11, t0
; drop frame 0
        li r8, 0x2C000000
        vbcst.32 v5, r8 | li r9, 0
        vbcst.32 v6, r9
        txpush v5, v6, m1
        halt
