; CRC and checksum with a 64-bit context, with work in flight in the other slots
;! expect fault COMMAND 3
;! data 0x0 8192 random
;! data 0x3000 256 zero
;! check 0x0 8192
;! check 0x3000 256
;! resume 200
        crcctx ctx0, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        crcctx ctx2, 64, 0x42F0E1EBA9EA3693, 0, 0, 0, r20, r21
        li r1, 0x100
        li r2, 4000
        li r3, 0x3000
        li r5, 0x5A5A1234
        vld v1, 0(r0)
        viota.32 v2
        vslli.32 v2, v2, 6
        vbcst.32 v4, r5
        vbcst.32 v9, r0
; long work in flight in other slots
        ccrc r0, r1, r2, ctx0 | vldg v3, r1, v2 | vadd.32 v5, v1, v1
        vldg v6, r1, v2 | vcupd v4, v1
        li r9, 100
        .raw 0x08c6004d, 0x20a30000, 0x05210880, 0x0581482c  ; ccrcsum on ctx2
        halt
        .org 200
        sw r6, 4(r3) | vadd.32 v10, v9, v1 | vcupd v4, v1
        vst v9, 64(r3)
        vst v4, 128(r3)
        halt
