; Doorbells both ways: wait for the host, store, ring back; the host reads the stores
;! scenario doorbell
;! data 0x4000 256 random
;! data 0x0 256 random
;! check 0x4000 128
;! rounds 2
        vld v1, 0(r0)
        vld v2, 64(r0)
        li r3, 0x4000
wait0:  dbrd r1
        andi r2, r1, 1
        beq r2, r0, wait0
        dbclr r2
        vst v1, 0(r3)
        sw r1, 4(r3)
        dbset r2
wait1:  dbrd r1
        andi r2, r1, 2
        beq.t r2, r0, wait1
        dbclr r2
        vst v2, 64(r3)
        sb r1, 70(r3)
        dbset r2
        halt
