; Block read into a frame still arriving: at the frame's first beat the
; program reads 320 bytes from host memory over bytes 1,000 to 1,319 of the
; 3,000-byte frame, which ingress writes about a hundred cycles later. The DMA
; writes each beat only after ingress has written the ring bytes under it, so
; the host's bytes are the ones left in data memory.
;! frame 3000 meta=0x32
;! rx_valid_pct 10
;! host 0x600000000 0x1000
;! check 0x20000 3000
;! expect_sreg 11 0
;! expect_sreg 12 0
        li r1, 0x1
        msetl m1, r1
        li r2, 0x0
        li r3, 0x6
        li r4, 0x3FFFF
        li r10, 320
spin:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, spin
        and r7, r5, r4
        addi r6, r7, 1000
        dmrd t1, r2, r6, r10
        rxstat v3, v1, m1
        vext r12, v3, 0
        srli r12, r12, 31
        dmwait r11, t1
; wait for tlast, then drop frame 0
done:   rxstat v3, v1, m1
        vext r13, v3, 0
        srli r13, r13, 31
        beq r13, r0, done
        li r8, 0x2C000000
        vbcst.32 v5, r8 | li r9, 0
        vbcst.32 v6, r9
        txpush v5, v6, m1
        halt
