; Program and data written as posted writes, then RUN at once: the core sees both
;! scenario dr05
;! data 0x0 1024 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r1, 0x2000
        lw r2, 0(r0)
        lw r3, 1020(r0)
        vld v1, 0(r0)
        vld v2, 960(r0)
        vst v1, 0(r1)
        vst v2, 64(r1)
        sw r2, 128(r1)
        sw r3, 132(r1)
        halt
