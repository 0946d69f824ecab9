; Release behind a CRC (DR-03): the ring is filled a second time up to frame
; 13, which the program holds while frames 0 to 12 are dropped, so frames 26
; and 27 wait for frame 13's space. Two CRCs of 9,000 bytes and a CRC of frame
; 13's payload are issued, then a drop releases frame 13. Frames 26 and 27 then
; arrive over frame 13; the CRC of frame 13 must fold its own bytes (r17), and
; rxpop before the drop finds no frame (r7).
;! frame 9000 count=28
;! expect_sreg 7 0
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0x1
        msetl m1, r1
        li r2, 0x03FFFFFF
        vbcst.32 v20, r2
        li r3, 0x2C000000
        vbcst.32 v21, r3
        li r3, 0x28000000
        vbcst.32 v23, r3
        vbcst.32 v22, r0 | li r4, 13
        li r10, 0x3FFFF
; frames 0 to 12: pop and drop each
drop:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, drop
        vand.32 v2, v1, v20, m1
        vor.32 v2, v2, v21, m1
        txpush v2, v22, m1
        addi r4, r4, -1
        bne r4, r0, drop
; frame 13 is held
keep:   rxpop v13, m1
        vext r13, v13, 0
        beq r13, r0, keep
; frames 14 to 25 are held, their rx words kept from 0x2000
        li r4, 12
        li r6, 0x2000
hold:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, hold
        sw r5, 0(r6)
        addi r6, r6, 4
        addi r4, r4, -1
        bne r4, r0, hold
        loopi 2000, pause
pause:  nop
        rxpop v3, m1
        vext r7, v3, 0
; CRCs of frames 24 and 23, then of frame 13's payload, then the drop of frame 13
        lw r8, 0x2028(r0)
        lw r9, 0x2024(r0)
        and r8, r8, r10
        and r9, r9, r10
        and r14, r13, r10
        li r11, 9000
        li r12, 8996
        ccrc r15, r8, r11, ctx0
        ccrc r16, r9, r11, ctx0
        ccrc r17, r14, r12, ctx0
        vand.32 v2, v13, v20, m1
        vor.32 v2, v2, v21, m1
        txpush v2, v22, m1
; frames 26 and 27 arrive over frame 13; send them whole and release them
        li r4, 2
fwd:    rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, fwd
        vand.32 v2, v1, v20, m1
        vor.32 v2, v2, v23, m1
        txpush v2, v22, m1
        addi r4, r4, -1
        bne r4, r0, fwd
        halt
