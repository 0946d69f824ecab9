; Cut-through: the program loads bytes of a beat not yet received beside a
; younger store into them, rewrites the header, stores into bytes not yet
; received and takes a CRC of the first 1,000 bytes while the 9,000-byte frame
; still arrives, then sends it with a new FCS; r12 records that the CRC result
; came before tlast
;! frame 9000 meta=0x77
;! rx_valid_pct 5
;! expect_sreg 12 0
;! expect_cut_through 1
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0x1
        msetl m1, r1
        li r2, 0x3FFFF
        li r10, 1000
spin:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, spin
        and r7, r5, r2
; a load of bytes 32 to 95 waits for beat 1, and a younger store into it must not pass (DR-04)
        vld v9, 32(r7)
        sh r5, 34(r7)
        lw r8, 12(r7)
        addi r8, r8, 1
        sw r8, 12(r7)
        sw r8, 4000(r7)
        ccrc r9, r7, r10, ctx0
        add r11, r9, r0
        rxstat v3, v1, m1
        vext r11, v3, 0
        srli r12, r11, 31
; send from byte 0 to the end less the FCS, append a new one, release
        li r3, 0x03FFFFFF
        vbcst.32 v20, r3
        li r4, 0x34000000
        vbcst.32 v21, r4
        vand.32 v2, v1, v20, m1
        vor.32 v2, v2, v21, m1
        vbcst.32 v4, r0
        txpush v2, v4, m1
        halt
