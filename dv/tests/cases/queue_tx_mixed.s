; Single-lane txpush bundles mixed with 16-lane and 8-lane ones, with staged
; segments and metadata, while egress is held back in random phases. The tx
; queue fills in steps of one descriptor as well as sixteen, so a 16-lane push
; finds every amount of room from none to the whole queue. Frames of 64, 130
; and 1,500 bytes are sent with end kind 1 and a new FCS, the single lanes
; with a staged segment first and the staged metadata, and the last
; descriptor only releases the ring through frame 15.
;! frame 64 count=4
;! frame 1500 count=4
;! frame 130 count=8
;! rx_start before
;! data 0x100 1024 random
;! tx_ready_pattern 20 300 5 80 70
;! watchdog 20000
        rxpop v1
        li r1, 0x03FFFFFF
        vbcst.32 v20, r1
        li r2, 0x14000000
        vbcst.32 v21, r2
        li r3, 0xC0000000
        vbcst.32 v22, r3
        li r4, 0x4000
        vbcst.32 v23, r4
        li r5, 0x100
        vbcst.32 v24, r5
        li r6, 0x03FC0000
        vbcst.32 v25, r6
        li r7, 0x2C000000
        vbcst.32 v26, r7
        vbcst.32 v30, r0
        li r8, 0x8000
        msetl m3, r8
        li r9, 0x5555
        msetl m2, r9

; Word A: kind 1 with FCS; the staged form adds the segment and the metadata
        vand.32 v2, v1, v20
        vor.32 v2, v2, v21
        vor.32 v3, v2, v22
; Staged segment of lane i: 0x100 + 16 i, 8 + i bytes, sent first
        viota.32 v10
        vslli.32 v11, v10, 4
        vadd.32 v11, v11, v24
        vaddi.32 v12, v10, 8
        vslli.32 v12, v12, 18
        vor.32 v13, v11, v12
        txseg v13
        txmeta v10, v1

; 20 rounds: all lanes, one lane staged, the same lane plain, even lanes
; staged, and the metadata restaged
        li r10, 1
        loopi 20, mix_end
        txpush v2, v30 | msetl m1, r10
        txpush v3, v23, m1 | slli r10, r10, 1
        txpush v2, v30, m1 | srli r11, r10, 16 | vaddi.32 v10, v10, 1
        txpush v3, v23, m2 | or r10, r10, r11
        txmeta v10, v1 | andi r10, r10, 0xFFFF
mix_end: txpush v2, v30, m1

; Release through frame 15 only
        vand.32 v9, v1, v25
        vor.32 v9, v9, v26
        txpush v9, v30, m3
        halt
