; Back-to-back runs of eight 512-byte blocks 528 apart, with two guard registers
; in turn: run r+1's guard issues before run r's guards are read (PR-03). The
; reads of runs 1 and 15 are 14 runs apart, and 60 bytes of block data a cycle
; allow at most 14 x 4,096 / 60 cycles between them (PCs 79 and 106).
;! data 0x0 0x11000 random
;! data 0x18000 0x400 zero
;! check 0x18000 0x400
;! measure runs 79 106
;! measure_max runs 955
        crcctx ctx0, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        li r9, 0x18000
        li r1, 0
        li r2, 512
        li r3, 528
        vguard v1, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vguard v2, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v1, 0(r9)
        vguard v1, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v2, 64(r9)
        vguard v2, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v1, 128(r9)
        vguard v1, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v2, 192(r9)
        vguard v2, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v1, 256(r9)
        vguard v1, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v2, 320(r9)
        vguard v2, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v1, 384(r9)
        vguard v1, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v2, 448(r9)
        vguard v2, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v1, 512(r9)
        vguard v1, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v2, 576(r9)
        vguard v2, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v1, 640(r9)
        vguard v1, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v2, 704(r9)
        vguard v2, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v1, 768(r9)
        vguard v1, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v2, 832(r9)
        vguard v2, r1, r2, r3, ctx0, 8 | addi r1, r1, 4224
        vst v1, 896(r9)
        vst v2, 960(r9)
        halt
