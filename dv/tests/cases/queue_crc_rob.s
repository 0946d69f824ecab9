; Written by dv/tests/queue/gen_crc_rob.py; edit the generator, not this file.
;
; CRC blocks answered out of order, round after round, so that the CRC
; reader's reorder buffer fills and drains. Six gathers with every lane in
; sub-bank 0 hold that sub-bank; a one-block CRC-32 on sub-banks 0 to 15 waits
; behind them while fifteen one-block CRC-32s on sub-banks 16 to 31 are
; answered first. A long CRC-32 and a checksum with an odd start and length
; follow, and every round moves the long CRC's start by 0x605 bytes and its
; length by 150. Each result is compared with the model as it is written and,
; from data memory at the end, with zlib's CRC-32 and an RFC 1071 checksum of
; the bytes: a ramp below 0x4000, and the generator's random bytes from
; queue_crc_rob.bin up to 0x8000.
;! data 0x0 0x4000 ramp
;! data 0x4000 0x4000 file:queue_crc_rob.bin
;! data 0x8000 0x2000 ramp
;! data 0xA000 0x800 random
;! data 0xC000 0x400 zero
;! check 0xC000 0x400
;! expect_word 0xc000 0xe7c329c7
;! expect_word 0xc004 0xc6a55d6e
;! expect_word 0xc008 0xa5fb3044
;! expect_word 0xc00c 0x299c3b21
;! expect_word 0xc010 0xae52202d
;! expect_word 0xc014 0x4f115fc0
;! expect_word 0xc018 0xaec2ab6d
;! expect_word 0xc01c 0xeeaf69c3
;! expect_word 0xc020 0xb7f762c1
;! expect_word 0xc024 0xd3a04cfa
;! expect_word 0xc028 0x8f4c429c
;! expect_word 0xc02c 0x2caea550
;! expect_word 0xc030 0xe2a9bed2
;! expect_word 0xc034 0x7d1ec52e
;! expect_word 0xc038 0xe75fea2f
;! expect_word 0xc03c 0xe488b5bf
;! expect_word 0xc040 0x00006455
;! expect_word 0xc044 0x74e3fb41
;! expect_word 0xc080 0xe870143b
;! expect_word 0xc084 0x23b3ee8a
;! expect_word 0xc088 0xdde2bbee
;! expect_word 0xc08c 0xd2ed91ce
;! expect_word 0xc090 0xd9c67b49
;! expect_word 0xc094 0xab012840
;! expect_word 0xc098 0xde672bf2
;! expect_word 0xc09c 0xd95b7925
;! expect_word 0xc0a0 0x4c89772e
;! expect_word 0xc0a4 0xfb67e9d2
;! expect_word 0xc0a8 0xec5523fe
;! expect_word 0xc0ac 0x70364c24
;! expect_word 0xc0b0 0xa29bcae7
;! expect_word 0xc0b4 0x6090d564
;! expect_word 0xc0b8 0x4a49951d
;! expect_word 0xc0bc 0x64b5171e
;! expect_word 0xc0c0 0x0000b4f9
;! expect_word 0xc0c4 0x610cab60
;! expect_word 0xc100 0x3562f9b6
;! expect_word 0xc104 0xb1d8b133
;! expect_word 0xc108 0xa3c69e2c
;! expect_word 0xc10c 0xfbe9a980
;! expect_word 0xc110 0x4f3effec
;! expect_word 0xc114 0xc3b479e0
;! expect_word 0xc118 0xf163382b
;! expect_word 0xc11c 0x0693d206
;! expect_word 0xc120 0x7aceb27d
;! expect_word 0xc124 0x9b6b885f
;! expect_word 0xc128 0xa55754f5
;! expect_word 0xc12c 0x4057dd1b
;! expect_word 0xc130 0xf5f749b0
;! expect_word 0xc134 0x84abee90
;! expect_word 0xc138 0x25d4d074
;! expect_word 0xc13c 0x62abc211
;! expect_word 0xc140 0x000015a6
;! expect_word 0xc144 0xff3cb659
;! expect_word 0xc180 0xac7ae638
;! expect_word 0xc184 0xd32563af
;! expect_word 0xc188 0x2bd5d942
;! expect_word 0xc18c 0x69cc3dab
;! expect_word 0xc190 0xb0066a11
;! expect_word 0xc194 0x339335aa
;! expect_word 0xc198 0xe70d85c3
;! expect_word 0xc19c 0x4ffc8c10
;! expect_word 0xc1a0 0x045c8914
;! expect_word 0xc1a4 0xc797b138
;! expect_word 0xc1a8 0x175b5c5d
;! expect_word 0xc1ac 0xeb7f0a62
;! expect_word 0xc1b0 0xc3b7f3df
;! expect_word 0xc1b4 0x54700ec7
;! expect_word 0xc1b8 0xd1c992e3
;! expect_word 0xc1bc 0x98741a43
;! expect_word 0xc1c0 0x0000a287
;! expect_word 0xc1c4 0x3000053c
;! expect_word 0xc200 0x2ec9922c
;! expect_word 0xc204 0x8c3f2cfd
;! expect_word 0xc208 0xd37eb642
;! expect_word 0xc20c 0xbf94e9e1
;! expect_word 0xc210 0x44e4a695
;! expect_word 0xc214 0x1b050b2f
;! expect_word 0xc218 0xdfd0e4bd
;! expect_word 0xc21c 0x0a3f73cb
;! expect_word 0xc220 0x0f6f3538
;! expect_word 0xc224 0x04056fd0
;! expect_word 0xc228 0x11122f54
;! expect_word 0xc22c 0x6297ac53
;! expect_word 0xc230 0x558a99f7
;! expect_word 0xc234 0x1d2698bd
;! expect_word 0xc238 0xaa37fed5
;! expect_word 0xc23c 0xe2a91b21
;! expect_word 0xc240 0x00004e7e
;! expect_word 0xc244 0x87f01a52
;! expect_word 0xc280 0xa92b8bd9
;! expect_word 0xc284 0x3d450a67
;! expect_word 0xc288 0x06ffeb4c
;! expect_word 0xc28c 0xa8f11fdf
;! expect_word 0xc290 0xc62a4719
;! expect_word 0xc294 0xae4bb858
;! expect_word 0xc298 0xa4df3843
;! expect_word 0xc29c 0xa1097822
;! expect_word 0xc2a0 0x4574b471
;! expect_word 0xc2a4 0x405419bf
;! expect_word 0xc2a8 0x9b723d5e
;! expect_word 0xc2ac 0xf5572e65
;! expect_word 0xc2b0 0xec0e1245
;! expect_word 0xc2b4 0x3523149f
;! expect_word 0xc2b8 0x9b1a4244
;! expect_word 0xc2bc 0x4e0d8766
;! expect_word 0xc2c0 0x00000a90
;! expect_word 0xc2c4 0x4895920a
;! expect_word 0xc300 0x7138790c
;! expect_word 0xc304 0xb78557a5
;! expect_word 0xc308 0x4f457e9f
;! expect_word 0xc30c 0xfae58f66
;! expect_word 0xc310 0xabf6ed19
;! expect_word 0xc314 0x46852828
;! expect_word 0xc318 0x947e639d
;! expect_word 0xc31c 0xc0e3b1b4
;! expect_word 0xc320 0x099fc9ce
;! expect_word 0xc324 0x8b782b51
;! expect_word 0xc328 0x9cd329e3
;! expect_word 0xc32c 0x64d5c054
;! expect_word 0xc330 0x493a9ab7
;! expect_word 0xc334 0x5234d4d2
;! expect_word 0xc338 0x8bb48fbb
;! expect_word 0xc33c 0xac23d445
;! expect_word 0xc340 0x000001d1
;! expect_word 0xc344 0x9d9f4c4e
;! expect_word 0xc380 0x29de7f30
;! expect_word 0xc384 0xd74083e1
;! expect_word 0xc388 0x65ed8648
;! expect_word 0xc38c 0x76bb6311
;! expect_word 0xc390 0x51426f8c
;! expect_word 0xc394 0xc44b5e47
;! expect_word 0xc398 0xf3e20d62
;! expect_word 0xc39c 0xd818981a
;! expect_word 0xc3a0 0xeaad5628
;! expect_word 0xc3a4 0xfe67b318
;! expect_word 0xc3a8 0x1623026a
;! expect_word 0xc3ac 0x840e7e90
;! expect_word 0xc3b0 0x06e450ef
;! expect_word 0xc3b4 0x7ca3d39a
;! expect_word 0xc3b8 0x29939b1e
;! expect_word 0xc3bc 0xfa77387d
;! expect_word 0xc3c0 0x0000fe24
;! expect_word 0xc3c4 0xab7d0146
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        viota.32 v1
        vslli.32 v2, v1, 7
        li r1, 0xA000
        li r2, 1000
        li r3, 0x1000
        li r4, 0x4040
        li r6, 64
        li r7, 0xc000
        li r5, 0x4000
        li r11, 64

        loopi 8, round_end
        vldg v10, r1, v2 | addi r9, r3, 1
        vldg v11, r1, v2 | addi r10, r2, -3
        vldg v12, r1, v2
        vldg v13, r1, v2
        vldg v14, r1, v2
        vldg v15, r1, v2
        ccrc r16, r5, r11, ctx0 | addi r5, r5, 0x800
        ccrc r17, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r18, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r19, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r20, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r21, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r22, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r23, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r24, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r25, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r26, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r27, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r28, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r29, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r30, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r31, r4, r6, ctx0 | addi r4, r4, 128
        ccrc r13, r3, r2, ctx0
        csum r15, r9, r10, r0
        sw r16, 0(r7)
        sw r17, 4(r7)
        sw r18, 8(r7)
        sw r19, 12(r7)
        sw r20, 16(r7)
        sw r21, 20(r7)
        sw r22, 24(r7)
        sw r23, 28(r7)
        sw r24, 32(r7)
        sw r25, 36(r7)
        sw r26, 40(r7)
        sw r27, 44(r7)
        sw r28, 48(r7)
        sw r29, 52(r7)
        sw r30, 56(r7)
        sw r31, 60(r7)
        sw r15, 64(r7) | addi r3, r3, 0x505
        sw r13, 68(r7)
        addi r2, r2, 150
        addi r4, r4, 128
round_end: addi r7, r7, 128
        halt
