; Tx descriptors: end kinds 0 to 3, staged segments first and second at odd
; byte offsets, staged and frame metadata, FCS appended or not, a staged
; segment reused by a later descriptor, two descriptors naming one frame, a
; release through the last frame, and txseg, txmeta and txpush with all, some
; and no lanes, with egress ready half of the cycles
;! frame 200 meta=0x0000AAAA0000BBBB
;! frame 129 meta=0x1111222233334444
;! frame 61 meta=0x5555666677778888
;! frame 300 meta=0x9999AAAABBBBCCCC
;! frame 100 meta=0xDDDDEEEEFFFF0001
;! rx_start before
;! tx_ready_pct 50
;! data 0x100 256 random
;! data 0x400 64 words:14,0,3,0,0
;! data 0x440 64 words:0x94000000,0x48000000,0x90000000,0x9C000000
;! data 0x480 64 words:0x4000,0,20,0
;! data 0x4C0 64 words:0x00380100,0x00000000,0x001C0183,0x00C801C1
;! data 0x500 64 words:0,0x12345678
;! data 0x540 64 words:0,0xCAFEBABE
;! data 0x580 64 words:0,0,0,0x08000000,0x74000000
;! data 0x5C0 64 words:0x9C000000
;! data 0x600 64 words:0,0,0,0,0xFEEDF00D
;! data 0x640 64 words:0,0,0,0,0x0BADCAFE
        rxpop v1
        li r1, 0x03FFFFFF
        vld v5, 0x400(r0)
        vld v3, 0x440(r0) | vbcst.32 v20, r1
        vld v4, 0x480(r0) | vand.32 v2, v1, v20
        vld v7, 0x4C0(r0) | vadd.32 v2, v2, v5
        vld v8, 0x500(r0) | vor.32 v12, v2, v3
        vld v9, 0x540(r0) | li r2, 0xF
        vld v6, 0x580(r0) | msetl m1, r2
        vld v11, 0x5C0(r0) | msetl m2, r0 | li r3, 0x18
        vor.32 v13, v2, v6 | li r4, 0x1
        vor.32 v14, v2, v11
        msetl m3, r3
        msetl m4, r4
        vbcst.32 v10, r1
; stage every lane, then lanes 0 to 3 again, then nothing; send lanes 0 to 3
        vld v15, 0x600(r0)
        vld v16, 0x640(r0)
        txseg v7
        txmeta v15, v16
        txseg v7, m1
        txmeta v8, v9, m1
        txseg v10, m2
        txmeta v10, v10, m2
        txpush v10, v10, m2
        txpush v12, v4, m1
; lane 0's staged segment alone, then frame 3 again, and frame 4 with the
; metadata staged for every lane and the release
        txpush v14, v4, m4
        txpush v13, v4, m3
        halt
