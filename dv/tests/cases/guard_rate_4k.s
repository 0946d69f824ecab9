; Back-to-back runs of eight 4,096-byte blocks 4,112 apart, with two guard
; registers in turn and run r+1's guard issued before run r's guards are read.
; The reads of runs 1 and 5 are four runs apart, and 60 bytes of block data a
; cycle allow at most 4 x 32,768 / 60 cycles between them (PCs 80 and 87).
;! data 0x0 0x10100 random
;! data 0x18000 0x400 zero
;! check 0x18000 0x400
;! measure runs 80 87
;! measure_max runs 2184
        crcctx ctx0, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        li r9, 0x18000
        li r1, 0
        li r4, 0x8080
        li r2, 4096
        li r3, 4112
        vguard v1, r1, r2, r3, ctx0, 8
        vguard v2, r4, r2, r3, ctx0, 8
        vst v1, 0(r9)
        vguard v1, r1, r2, r3, ctx0, 8
        vst v2, 64(r9)
        vguard v2, r4, r2, r3, ctx0, 8
        vst v1, 128(r9)
        vguard v1, r1, r2, r3, ctx0, 8
        vst v2, 192(r9)
        vguard v2, r4, r2, r3, ctx0, 8
        vst v1, 256(r9)
        vst v2, 320(r9)
        halt
