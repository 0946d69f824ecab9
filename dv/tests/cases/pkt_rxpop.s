; rxpop with all lanes, two lanes and no lane, and with more lanes than frames;
; rxstat and rxmeta with all lanes, some lanes and no lane after tlast
;! frame 60 meta=0x1122334455667789
;! frame 129 meta=0xA5A5A5A5F0F0F0F0
;! frame 64 meta=0x0123456789ABCDEF
;! frame 1518 meta=0x8000000000000001
;! frame 65 meta=0x7FFFFFFFFFFFFFFE
;! rx_start before
        vbcst.32 v1, r0 | li r1, 0x0005
        msetl m1, r1
        msetl m2, r0
        vbcst.32 v2, r0
        vbcst.32 v3, r0
        vbcst.32 v4, r0
; frames 0 and 1 go to lanes 0 and 2, then nothing, then 2 to 4 in lanes 0 to 2
        rxpop v1, m1
        rxpop v2, m2
        rxpop v3
        rxpop v4
; status and both metadata halves after tlast
        rxstat v5, v1, m1
        rxstat v6, v3, m1
        rxmeta v7, v1, 0, m1
        rxmeta v8, v1, 1, m1
        rxmeta v9, v3, 0
        rxmeta v10, v3, 1
        vbcst.32 v11, r0
        li r2, 0x7
        msetl m3, r2
        rxstat v11, v3, m3
        vbcst.32 v12, r0
        vbcst.32 v13, r0
        rxstat v12, v3, m2
        rxmeta v13, v3, 1, m2
        halt
