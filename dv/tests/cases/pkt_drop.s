; Ring full and drop: 14 frames of 9,000 bytes leave less than a largest frame
; before the ring's end, so frame 14 belongs at the ring base over frames 0
; and 1 and must wait. After a pause rxpop still finds no frame (r6). A
; scatter with all 16 lanes in one sub-bank goes into frame 0, a descriptor
; with no segment drops frames 0 and 1, and frame 14 then arrives over them;
; its bytes must be those received, in memory and on egress.
;! frame 9000 count=14
;! frame 9000 meta=0x14
;! tx_ready_pct 100
;! expect_sreg 6 0
;! check 0x20070 9000
        li r1, 0xFFFF
        msetl m1, r1
        li r2, 0x1
        msetl m2, r2
        li r3, 0x03FFFFFF
        li r4, 14
spin:   rxpop v1, m2
        vext r5, v1, 0
        beq r5, r0, spin
        addi r4, r4, -1
        bne r4, r0, spin
        loopi 2000, pause
pause:  nop
        rxpop v2, m2
        vext r6, v2, 0
; scatter into frame 0 at 128-byte steps, then drop frames 0 and 1
        li r7, 0x20000
        viota.32 v3
        vslli.32 v3, v3, 7
        vbcst.32 v4, r3
        vsts v4, r7, v3, m1
        li r8, 0x2C040000
        vbcst.32 v5, r8 | li r9, 0
        vbcst.32 v6, r9
        txpush v5, v6, m2
; frame 14 arrives at the ring base; send it whole and release everything
wait:   rxpop v7, m2
        vext r5, v7, 0
        beq r5, r0, wait
        vbcst.32 v20, r3
        li r10, 0x28000000
        vbcst.32 v21, r10
        vand.32 v8, v7, v20, m2
        vor.32 v8, v8, v21, m2
        txpush v8, v6, m2
        halt
