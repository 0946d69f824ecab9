; Results that the job DMA must drop as strays, among results and drops
;
; Each pass takes up to 16 jobs and sends each job's packet back whole with a
; release, or drops the job when its metadata bit 16 is set. Before that, a job
; with bit 17 set gets a result without a release, so that the releasing
; result is its second, and a job with bit 18 set gets a result under the
; other generation bit 14. Every pass after the first also sends 64 staged
; bytes under the tag of the last pass's lane 0 job, which was released then.
;! scenario job_stream
;! jobs 2000
;! job_mix drop=5 double=6 wrong_generation=6
;! data 0x3000 0x800 random

; Word A fields: result without release, result with release, drop, late stray
        li r1, 0x03FFFFFF
        li r2, 0x68000000
        li r3, 0x48000000
        li r4, 0x2C000000
        li r5, 0xCC000000
        vbcst.32 v20, r1
        vbcst.32 v21, r2
        vbcst.32 v23, r3
        vbcst.32 v24, r4
        vbcst.32 v19, r5
        vbcst.32 v22, r0

; Request bits, the generation bit to flip, the staged segment of 64 bytes at 0x3400
        li r6, 0x10000
        li r7, 0x20000
        li r8, 0x40000
        li r9, 0x4000
        li r10, 0x1003400
        vbcst.32 v25, r6
        vbcst.32 v26, r7
        vbcst.32 v27, r8
        vbcst.32 v28, r9
        vbcst.32 v29, r10
        li r11, 1
        li r30, 0

; Take up to 16 jobs; look again while there is none
batch:  rxpop v1
        vcmp.lt.32 m1, v1, v22
        bany.t m1, some
        jmp batch
some:   rxstat v4, v1
        vcmp.lt.32 m2, v4, v22
        mandn m3, m1, m2
        bany m3, some
        rxmeta v5, v1, 0
        rxmeta v6, v1, 1
        vand.32 v2, v1, v20

; The late stray, on lane 0 and naming this pass's first frame
        beq r30, r0, early
        msetl m3, r11
        txseg v29, m3
        txmeta v15, v16, m3
        vor.32 v3, v2, v19
        txpush v3, v22, m3
early:  vor.32 v15, v5, v22
        vor.32 v16, v6, v22
        li r30, 1

; First results: the double ones as they are, the others under the other generation
        vand.32 v10, v5, v26
        vcmp.ne.32 m5, v10, v22
        vand.32 v10, v5, v27
        vcmp.ne.32 m6, v10, v22
        mand m5, m5, m1
        mand m6, m6, m1
        vxor.32 v7, v5, v28
        vsel v8, v7, v5, m6
        txmeta v8, v6
        mor m2, m5, m6
        vor.32 v3, v2, v23
        txpush v3, v22, m2

; Then the releasing result or the drop of every job
        txmeta v5, v6
        vand.32 v10, v5, v25
        vcmp.ne.32 m4, v10, v22
        vsel v11, v24, v21, m4
        vor.32 v3, v2, v11
        txpush v3, v22, m1
        jmp batch
