; Table reads against a slow memory while the job DMA reads 40 job packets:
; four rounds of eight 16-lane reads, one 64-byte beat per lane, each lane in
; its own host page, each round waiting on its eight tags
;! mem_profile slow
;! jobs 40
;! data 0x10000 0x2000 zero
;! check 0x10000 0x2000
;! host 0x900000000 0x10000 random
        viota.32 v1
        vslli.32 v3, v1, 12
        vslli.32 v7, v1, 6
        li r20, 0x10000
        vbcst.32 v30, r20
        vadd.32 v7, v7, v30
        li r21, 0x400
        vbcst.32 v31, r21
        li r22, 0x40
        vbcst.32 v29, r22
        li r4, 0x0
        li r5, 0x9
; destinations of the eight tags, 1 KB apart
        vor.32 v10, v7, v7
        vadd.32 v11, v10, v31
        vadd.32 v12, v11, v31
        vadd.32 v13, v12, v31
        vadd.32 v14, v13, v31
        vadd.32 v15, v14, v31
        vadd.32 v16, v15, v31
        vadd.32 v17, v16, v31
; four rounds, each of eight reads and the waits on their tags
        loopi 4, round_end
        vadd.32 v3, v3, v29
        dmtrd t0, r4, v3, v10
        vadd.32 v3, v3, v29
        dmtrd t1, r4, v3, v11
        vadd.32 v3, v3, v29
        dmtrd t2, r4, v3, v12
        vadd.32 v3, v3, v29
        dmtrd t3, r4, v3, v13
        vadd.32 v3, v3, v29
        dmtrd t4, r4, v3, v14
        vadd.32 v3, v3, v29
        dmtrd t5, r4, v3, v15
        vadd.32 v3, v3, v29
        dmtrd t6, r4, v3, v16
        vadd.32 v3, v3, v29
        dmtrd t7, r4, v3, v17
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
round_end: dmwait r17, t7
        halt
