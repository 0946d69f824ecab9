; Bad frames: FCS, upstream error (also on a one-beat frame) and frames of
; 9,300 and 9,217 bytes, each sent with an inverted FCS and the error flag, one
; bad frame sent whole without an appended FCS, a good frame whose new FCS
; fills a beat of its own and a good frame of exactly 9,216 bytes; status words
; of all eight; egress ready 30 % of cycles
;! frame 100 badfcs meta=0x10
;! frame 200 error meta=0x20
;! frame 9300 meta=0x30
;! frame 68 meta=0x41
;! frame 70 badfcs meta=0x50
;! frame 60 error meta=0x61
;! frame 9216 meta=0x70
;! frame 9217 meta=0x80
;! rx_start before
;! tx_ready_pct 30
;! data 0x440 64 words:0x14000000,0x14000000,0x14000000,0x14000000,0x14000000,0x14000000,0x14000000,0x28000000
        rxpop v1
        li r1, 0x03FFFFFF
        vld v3, 0x440(r0) | vbcst.32 v20, r1
        vand.32 v2, v1, v20
        vor.32 v2, v2, v3 | li r2, 0xFF
        msetl m1, r2
        rxstat v5, v1, m1
        rxmeta v6, v1, 0, m1
        vbcst.32 v4, r0
        txpush v2, v4, m1
        halt
