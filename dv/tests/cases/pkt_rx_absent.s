; rxstat and rxmeta of a frame not yet arrived and of a released frame read
; zero; the frame still held reads its status (length 70, frame 1, tlast)
;! frame 100 meta=0x2222333344445550
;! frame 70 meta=0x6666777788889990
;! rx_start before
;! expect_sreg 10 0
;! expect_sreg 11 0
;! expect_sreg 12 0
;! expect_sreg 13 0
;! expect_sreg 14 0
;! expect_sreg 15 0
;! expect_sreg 16 0x80040046
        li r1, 0x1
        msetl m1, r1
        rxpop v1, m1
        rxpop v2, m1
; frame 2 has not arrived: the rx word of frame 1 with the frame number raised by one
        li r2, 0x40000
        vbcst.32 v3, r2
        vadd.32 v10, v2, v3, m1
        rxstat v11, v10, m1
        rxmeta v12, v10, 0, m1
        rxmeta v13, v10, 1, m1
        vext r10, v11, 0
        vext r11, v12, 0
        vext r12, v13, 0
; release frame 0 alone with a push that sends nothing (end kind 3)
        li r3, 0x03FFFFFF
        vbcst.32 v20, r3
        li r4, 0x2C000000
        vbcst.32 v21, r4
        vand.32 v4, v1, v20, m1
        vor.32 v4, v4, v21, m1
        vbcst.32 v5, r0
        txpush v4, v5, m1
        loopi 3000, pause
pause:  nop
        rxstat v14, v1, m1
        rxmeta v15, v1, 0, m1
        rxmeta v16, v1, 1, m1
        vext r13, v14, 0
        vext r14, v15, 0
        vext r15, v16, 0
        rxstat v17, v2, m1
        vext r16, v17, 0
        halt
