; A store to the unread end of a long block write issues more than 128
; bundles after it, so the ages of the two wrap around; the store must
; still wait until the DMA has read those bytes
;! mem_profile slow
;! data 0x0 0x10000 random
;! check 0x0 0x10000
        li r2, 0x0
        li r3, 0xb
        li r5, 0xffff
        dmwr t0, r2, r0, r5
        li r6, 0xff00
        loopi 150, spin
        add r7, r7, r6
spin:   xor r8, r8, r7
        sw r7, 0xfc(r6)
        vbcst.32 v1, r8
        vst v1, 0x80(r6)
        dmwait r9, t0
        halt
