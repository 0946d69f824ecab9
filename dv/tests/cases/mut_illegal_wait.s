; Illegal syllable naming a register that waits for a CRC
;! expect fault ILLEGAL 0
;! data 0x0 65536 random
;! watchdog 300
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0
        li r2, 65535
        ccrc r10, r1, r2, ctx0
; An illegal syllable writes no register, so this bundle must fault at once rather than wait
; about 1,000 cycles for r10, which its destination field names; the watchdog ends such a wait
        .raw 0xfd400000, 0, 0, 0
        halt
