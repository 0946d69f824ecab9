; Ring release right behind a CRC of the frame it frees: 14 frames of 9,000
; bytes fill the ring, so frame 14 belongs at the ring base over frames 0 and
; 1 and must wait. The program starts a CRC-32 over the whole of frame 0 and
; drops frames 0 and 1 with a txpush 0 to 3 bundles later. In one bundle the
; slot-1 txpush is older than the slot-3 CRC, which then may not read the
; frame, so the CRC is never placed beside it. In the older variant a CRC of
; frame 13's last 64 bytes, which ingress sends slowly, goes first, and the
; CRC of frame 0 reads behind it; otherwise the program waits for frame 13's
; tlast, so that frame 14 waits at the port. Frame 14 is offered before the
; run or a number of cycles after the txpush. A CRC-32 over a good frame with
; its FCS leaves the residue 0x2144DF1C (r15), and data memory and egress must
; hold frame 14.
;! frame 9000 count=15
;! tx_ready_pct 100
;! release_select 0x1000
;! release_hold 14
;! slow_frame 13 7
;! expect_sreg 15 0x2144DF1C
;! check 0x20070 9000
;! release_variant gap=0 older=no offer=before
;! release_variant gap=1 older=no offer=before
;! release_variant gap=2 older=no offer=before
;! release_variant gap=3 older=no offer=before
;! release_variant gap=0 older=yes offer=before
;! release_variant gap=1 older=yes offer=before
;! release_variant gap=2 older=yes offer=before
;! release_variant gap=3 older=yes offer=before
;! release_variant gap=0 older=no offer=0
;! release_variant gap=0 older=no offer=145
;! release_variant gap=0 older=no offer=148
;! release_variant gap=0 older=no offer=150
;! release_variant gap=0 older=no offer=152
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        lw r20, 0x1000(r0)
        li r1, 0x1
        msetl m1, r1
        andi r21, r20, 3
        andi r22, r20, 4
        li r6, 0x20000
        li r7, 9000
        li r27, 64
        li r8, 0x2C040000
        vbcst.32 v5, r8 | li r9, 0
        vbcst.32 v6, r9
        li r10, 0x3FFFF
        li r4, 14
; take the 14 frames that fit, frame 13's rx word last
spin:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, spin
        addi r4, r4, -1
        bne r4, r0, spin
        and r26, r5, r10
        addi r26, r26, 8936
; fold frame 13's last block first in the older variant, while the block still arrives
        beq r22, r0, last
        ccrc r16, r26, r27, ctx0
        jmp pick
; otherwise wait for frame 13's tlast, so that frame 14 waits at the port
last:   rxstat v3, v1, m1
        vext r13, v3, 0
        srli r13, r13, 31
        beq r13, r0, last
pick:   li r23, 1
        beq r21, r0, gap0
        beq r21, r23, gap1
        li r23, 2
        beq r21, r23, gap2
; fold frame 0, then drop frames 0 and 1 after 3, 2, 1 or 0 bundles
gap3:   ccrc r15, r6, r7, ctx0
        nop
        nop
        nop
        txpush v5, v6, m1 | jmp sent
gap2:   ccrc r15, r6, r7, ctx0
        nop
        nop
        txpush v5, v6, m1 | jmp sent
gap1:   ccrc r15, r6, r7, ctx0
        nop
        txpush v5, v6, m1 | jmp sent
gap0:   ccrc r15, r6, r7, ctx0
        txpush v5, v6, m1
; frame 14 arrives at the ring base; send it whole and release everything
sent:   li r12, 0x03FFFFFF
wait:   rxpop v7, m1
        vext r5, v7, 0
        beq r5, r0, wait
        vbcst.32 v20, r12
        li r10, 0x28000000
        vbcst.32 v21, r10
        vand.32 v8, v7, v20, m1
        vor.32 v8, v8, v21, m1
        txpush v8, v6, m1
        halt
