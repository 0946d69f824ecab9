; Ring release beside a long DMA read: 14 frames of 9,000 bytes fill the
; ring, so frame 14 belongs at the ring base over frames 0 and 1 and must
; wait. A 48 KB block read from a slow memory into a buffer below the ring is
; issued, then a descriptor with no segment drops frames 0 and 1. The read
; command writes data memory only, so the release must not wait for it: frame
; 14 must take its first beat before the last read beat of the command
; arrives. Frame 14 is then sent whole, and the buffer must hold the host's
; bytes once the command completes.
;! frame 9000 count=14
;! frame 9000 meta=0x14
;! mem_profile slow
;! host 0x600000000 0xC000
;! tx_ready_pct 100
;! check 0x0 0xC000
;! expect_sreg 11 0
;! expect_first_beat_before_last_read 14
        li r1, 0x1
        msetl m1, r1
        li r2, 0x0
        li r3, 0x6
        li r4, 14
; take the 14 frames that fit
spin:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, spin
        addi r4, r4, -1
        bne r4, r0, spin
; read 48 KB from the host below the ring, then drop frames 0 and 1
        li r6, 0x0
        li r7, 0xC000
        dmrd t0, r2, r6, r7
        li r8, 0x2C040000
        vbcst.32 v5, r8 | li r9, 0
        vbcst.32 v6, r9
        txpush v5, v6, m1
; frame 14 arrives at the ring base; send it whole and release everything
        li r12, 0x03FFFFFF
wait:   rxpop v7, m1
        vext r5, v7, 0
        beq r5, r0, wait
        vbcst.32 v20, r12
        li r10, 0x28000000
        vbcst.32 v21, r10
        vand.32 v8, v7, v20, m1
        vor.32 v8, v8, v21, m1
        txpush v8, v6, m1
        dmwait r11, t0
        halt
