; Descriptors with no ring segment (end kind 3) and a staged segment, naming
; bad frames, with and without an appended FCS: they send no byte of the
; frame, so they leave as good frames with a plain FCS and no error flag
;! frame 100 badfcs meta=0x10
;! frame 200 error meta=0x20
;! rx_start before
;! data 0x100 128 random
;! data 0x440 64 words:0x9C000000,0x8C040000,0x9C040000
;! data 0x480 64 words:0x00280100,0x00100113,0x00FC0101
        rxpop v1
        li r1, 0x03FC0000
        vld v3, 0x440(r0) | vbcst.32 v20, r1
        vld v4, 0x480(r0) | vand.32 v2, v1, v20
        vor.32 v2, v2, v3 | li r2, 0x7
        msetl m1, r2
        vbcst.32 v5, r0
        txseg v4, m1
        txpush v2, v5, m1
; drop both frames
        li r3, 0x2C040000
        vbcst.32 v6, r3 | li r4, 0x1
        msetl m2, r4
        txpush v6, v5, m2
        halt
