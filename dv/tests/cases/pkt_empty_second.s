; Ring segments of 64 and 128 bytes joined to an empty staged segment placed
; second, without and with an appended FCS: end kind 1 on frames of 68 and
; 132 bytes, then end kind 2 on frames of 64 and 128 bytes. Controls of 60
; and 100 bytes go ahead of them, and a frame sent plain behind them must
; still leave. Every lane releases its own frame. The inline build takes the
; frames below, and the lookaside build jobs of the same lengths.
;! frame 60 meta=0x1000000000000010
;! frame 104 meta=0x1100000000000020
;! frame 68 meta=0x1200000000000030
;! frame 132 meta=0x1300000000000040
;! frame 64 meta=0x1400000000000050
;! frame 128 meta=0x1500000000000060
;! frame 300 meta=0x1600000000000070
;! rx_start before
;! job_lengths 60 104 68 132 64 128 300
; word A flags per lane: end kind, release, staged segment, FCS on lanes 1, 3, 4 and 6
;! data 0x400 64 words:0xA8000000,0xB4000000,0xA4000000,0xB4000000,0xB8000000,0xA8000000,0x34000000
        rxpop v1
        li r1, 0x03FFFFFF
        li r2, 0x7F
        li r3, 0x6000
        vbcst.32 v20, r1
        vld v3, 0x400(r0)
        vand.32 v2, v1, v20
        vor.32 v5, v2, v3
; stage start 0x6000 with length 0 on every lane, word B zero
        vbcst.32 v7, r3
        vbcst.32 v4, r0
        msetl m1, r2
        txseg v7, m1
        txpush v5, v4, m1
        halt
