; Every window slot of the data memory in use at once
;
; Gathers of 16 words in sub-bank 0 and in sub-bank 16 follow one another, so
; that both sub-banks stay busy. Every 64-byte block holds one of the two, so
; a block read or write of any requester waits there behind the older
; gathers. A block read and a block write of the DMA, a 65,535-byte CRC, the
; egress of the frames that the loop forwards, host writes of data memory
; (;! host_writes) and ingress all run while the gathers hold the sub-banks.
; The program also runs on the lookaside build, where the frames are jobs.
;! mem_profile fast
;! mem_ready_pct 100 100 100
;! mem_resp_pct 100 100
;! mem_latency 24 24
;! data 0x0 0x10000 random
;! data 0x1F000 0x100 zero
;! check 0x10000 0xC000
;! check 0x1C000 0x2000
;! check 0x1F000 0x100
;! host 0x700000000 0xC000 random
;! host_writes 0x1C000 0x2000
;! frame 9000 count=12
;! jobs 12
;! job_length 9000 9000
;! job_start early
        crcctx ctx1, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        viota.32 v1
        vslli.32 v2, v1, 7
        li r1, 0x8000
        li r2, 0x8040

; Block read of 48 KB, block write of 64 KB less one byte, CRC of the same
        li r3, 0x0
        li r4, 0x7
        li r5, 0x10000
        li r6, 0xC000
        li r7, 0x0
        li r8, 0x8
        li r9, 0xFFFF
        dmrd t0, r3, r5, r6
        dmwr t1, r7, r0, r9
        ccrc r10, r0, r9, ctx1

; Forward each frame whole with a release, one per pass, until 12 are sent
; and at least 100 passes are made
        li r11, 0x03FFFFFF
        li r12, 0x28000000
        li r13, 12
        li r19, 100
        li r14, 1
        msetl m2, r14
        vbcst.32 v20, r11
        vbcst.32 v21, r12
        vbcst.32 v22, r0
        vbcst.32 v3, r0
pass:   vldg v10, r1, v2
        vldg v11, r2, v2
        vldg v12, r1, v2
        vldg v13, r2, v2
        vldg v14, r1, v2
        vldg v15, r2, v2
        rxpop v3, m2
        vcmp.lt.32 m1, v3, v22
        vand.32 v4, v3, v20
        vor.32 v4, v4, v21
        txpush v4, v22, m1
        vext r15, v3, 0
        srli r15, r15, 31
        sub r13, r13, r15
        addi r19, r19, -1
        bne r13, r0, pass
        blt r0, r19, pass

; Statuses, the CRC and the last gathers for the memory check
        dmwait r16, t0
        dmwait r17, t1
        li r18, 0x1F000
        sw r10, 0(r18)
        sw r16, 4(r18)
        sw r17, 8(r18)
        vst v14, 64(r18)
        vst v15, 128(r18)
        halt
