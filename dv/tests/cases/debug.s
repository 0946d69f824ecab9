; Debug access to every register class, then a resume that uses written registers
;! scenario debug
;! data 0x0 512 random
;! data 0x2000 1024 zero
;! check 0x2000 1024
;! resume 100
        li r1, 0x1234
        li r2, 0x80000000
        vld v0, 0(r0)
        vld v5, 64(r0)
        vld v10, 128(r0)
        vld v15, 192(r0)
        vld v20, 256(r0)
        vld v25, 320(r0)
        vld v30, 384(r0)
        vcmp.ltu.8 m1, v0, v5
        vcmp.lt.16 m3, v10, v15
        vcmp.ne.32 m5, v20, v25
        vcmp.eq.8 m7, v30, v30
        loopi 3, outer
        loopi 5, inner
        addi r3, r3, 1
inner:  halt
outer:  nop
        halt
        .org 100
        li r9, 0x2000
        sw r1, 0(r9)
        sw r4, 4(r9)
        sw r31, 8(r9)
        vst v0, 64(r9), m1
        vst v5, 128(r9), m3
        vst v10, 192(r9)
        vst v15, 256(r9), m7
        vst v30, 320(r9), m5
        exget r5
        mgetl r6, m1
        halt
