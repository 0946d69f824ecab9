; Staged segments of 64 and 128 bytes placed first (word B bit 14) ahead of a
; ring segment of end kind 0 and length 0, without and with an appended FCS.
; Controls of 60 and 100 bytes go ahead of them, and a frame sent plain behind
; them must still leave. Every lane releases its own frame, whose metadata
; the result carries. The inline build takes the frames below, and the
; lookaside build jobs of the same lengths.
;! frame 60 meta=0x2000000000000010
;! frame 100 meta=0x2100000000000020
;! frame 64 meta=0x2200000000000030
;! frame 128 meta=0x2300000000000040
;! frame 64 meta=0x2400000000000050
;! frame 128 meta=0x2500000000000060
;! frame 300 meta=0x2600000000000070
;! rx_start before
;! job_lengths 60 100 64 128 64 128 300
;! data 0x100 0x300 random
; word A flags per lane: end kind 0 (lane 6: end kind 1 and no staged segment),
; release, staged segment, FCS on lanes 1, 3, 4 and 6
;! data 0x400 64 words:0xA0000000,0xB0000000,0xA0000000,0xB0000000,0xB0000000,0xA0000000,0x34000000
; word B: staged segment first, ring length 0
;! data 0x440 64 words:0x4000,0x4000,0x4000,0x4000,0x4000,0x4000,0
; segment words: 60, 100, 64, 128, 64 and 128 bytes of scratch at odd starts
;! data 0x480 64 words:0x00F00101,0x01900183,0x01000205,0x02000247,0x01000301,0x020002C1
        li r1, 0x03FFFFFF
        li r2, 0x7F
        vld v3, 0x400(r0) | vbcst.32 v20, r1
        vld v4, 0x440(r0) | msetl m1, r2
        vld v7, 0x480(r0)
        rxpop v1
        vand.32 v2, v1, v20
        vor.32 v5, v2, v3
        txseg v7, m1
        txpush v5, v4, m1
        halt
