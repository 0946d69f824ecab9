; Unaligned vector loads and stores at all 64 offsets, with masks and a partial EXEC
;! data 0x0 8192 random
;! data 0x2000 12288 zero
;! check 0x2000 12288
        vld v1, 0(r0)
        vld v2, 64(r0)
        vcmp.ltu.8 m1, v1, v2
        li r1, 0x80
        li r2, 0x2000
        li r3, 0x3000
        loopi 64, sweep_end
        vld v3, 0(r1)
        vld v4, 3(r1), m1
        vst v3, 0(r2)
        vst v4, 0(r3), m1
        addi r1, r1, 1
        addi r2, r2, 65
sweep_end: addi r3, r3, 63
; negative offsets and the largest offsets
        li r4, 0x1200
        vld v5, -4096(r4)
        li r5, 0x100
        vld v6, 4095(r0)
        li r6, 0x3E00
        vst v6, -1(r6)
        vst v5, 4095(r6), m1
; partial EXEC on loads and stores
        li r7, 0x8421
        exsetr r7
        vld v1, 5(r0)
        vst v2, 7(r6)
        vld v2, 33(r0), m1
        exsetr r0
        vld v1, 9(r0)
        vst v1, 100(r6)
        li r8, 0xFFFF
        exsetr r8
; a store followed at once by a load of overlapping bytes
        vst v1, 200(r6)
        vld v7, 230(r6)
        vst v7, 231(r6), m1
        vld v8, 199(r6)
        halt
