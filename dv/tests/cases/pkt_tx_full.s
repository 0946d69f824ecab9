; 48 descriptors for 16 frames under slow egress: txpush waits while the tx
; queue lacks room for its lanes, every frame is sent three times in order,
; and the last descriptor releases the ring through frame 15
;! frame 300 count=16
;! rx_start before
;! tx_ready_pct 5
;! data 0x440 64 words:0,0,0,0,0,0,0,0,0,0,0,0,0,0,0,0x20000000
        rxpop v1
        li r1, 0x03FFFFFF
        vbcst.32 v20, r1
        li r2, 0x14000000
        vbcst.32 v21, r2 | vld v3, 0x440(r0)
        vand.32 v2, v1, v20
        vor.32 v2, v2, v21
        vor.32 v5, v2, v3
        vbcst.32 v4, r0
        txpush v2, v4
        txpush v2, v4
        txpush v5, v4
        rxstat v6, v1
        halt
