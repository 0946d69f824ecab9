; A slot-1 store and a slot-3 CRC over the same bytes in one bundle: the CRC sees the store
;! data 0x0 1024 random
;! check 0x0 1024
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0x100
        li r2, 64
        li r3, 0xA5A5A5A5
        vld v1, 0x300(r0)
        sw r3, 0(r1) | ccrc r4, r1, r2, ctx0
        sw r3, 60(r1) | csum r5, r1, r2, r0
        vst v1, 2(r1) | ccrcsum r6, r1, r2, r0, ctx0
        li r7, 0x181
        li r8, 200
        sb r3, 150(r7) | ccrc r9, r7, r8, ctx0
        vst v1, 0(r7), m0 | ccrc r10, r7, r8, ctx0
        li r11, 0x200
        viota.32 v2
        vslli.32 v2, v2, 2
        vsts v1, r11, v2 | csum r12, r11, r2, r0
        halt
