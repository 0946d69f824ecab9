; CRC-32C and Internet checksum of every job, without end
;
; Each pass takes up to 16 jobs with one rxpop, waits for their last bytes,
; and returns each job's CRC in metadata bits 63:32 and its checksum in bits
; 31:16, with the job's tag in bits 15:8. A job whose metadata bit 16 is set is
; dropped with a release and no result. Every fourth pass also reads a 16-lane
; table and writes the CRCs and checksums of the pass before to host memory,
; so that the table DMA shares the memory master with the job DMA.
;! scenario job_stream
;! jobs 10000
;! job_mix drop=5 read_error=1 write_error=1 desc_error=1 malformed=1 overflow=3 short=75 long=3
;! data 0x3000 0x800 zero
;! host 0x900000000 0x10000 random
;! host 0x900010000 0x8000 zero
        crcctx ctx1, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21

; Word A masks and fields, the tag mask, the drop request bit
        li r1, 0x03FFFFFF
        li r2, 0x68000000
        li r3, 0x3000
        li r4, 0x2C000000
        li r5, 0x10000
        li r6, 0x3FFFF
        li r7, 0x3FFF
        li r13, 0xFF00
        vbcst.32 v18, r6
        vbcst.32 v19, r7
        li r15, 64
        vbcst.32 v20, r1
        vbcst.32 v21, r2
        vbcst.32 v22, r0
        vbcst.32 v23, r13
        vbcst.32 v24, r4
        vbcst.32 v25, r5

; Table lanes a page apart, destinations from 0x3400; block writes of 128 bytes
        li r14, 0x3400
        li r16, 0x3080
        li r17, 128
        li r24, 0
        li r25, 0x9
        li r22, 0x10000
        li r23, 0x9
        li r26, 0
        li r18, 0
        li r29, 0
        li r31, 0
        viota.32 v26
        vslli.32 v30, v26, 12
        vslli.32 v27, v26, 6
        vbcst.32 v28, r14
        vadd.32 v31, v27, v28

; Take up to 16 jobs; look again while there is none
batch:  rxpop v1
        vcmp.lt.32 m1, v1, v22
        bany.t m1, some
        jmp batch

; Every fourth pass, start the table read and the write of the last values
some:   addi r31, r31, 1
        andi r31, r31, 3
        bne r31, r0, wait
        addi r26, r26, 64
        andi r26, r26, 0xFC0
        vbcst.32 v29, r26
        vadd.32 v29, v30, v29
        dmtrd t0, r24, v29, v31
        add r22, r5, r18
        dmwr t1, r22, r16, r17
        addi r18, r18, 128
        andi r18, r18, 0x7F80

; Wait until every job of the pass has its last byte
wait:   rxstat v4, v1
        vcmp.lt.32 m2, v4, v22
        mandn m3, m1, m2
        bany m3, wait
        rxmeta v5, v1, 0

; Starts, and lengths with zero for a lane without a job
        vand.32 v12, v1, v18
        vand.32 v13, v4, v19
        vsel v13, v13, v22, m1
        vst v12, 0(r3)
        vst v13, 64(r3)
        li r10, 0

; Four lanes per round, all four commands in the unit before the first result is
; stored; rxpop fills the low lanes first, so a round whose first lane is empty
; ends the pass, and a command of length zero stands in for an empty lane
lane:   add r9, r3, r10
        lw r8, 0(r9)
        lw r11, 64(r9)
        lw r19, 4(r9)
        lw r30, 68(r9)
        beq r11, r0, staged
        ccrcsum r12, r8, r11, r0, ctx1
        lw r8, 8(r9)
        lw r11, 72(r9)
        ccrcsum r20, r19, r30, r0, ctx1
        lw r19, 12(r9)
        lw r30, 76(r9)
        ccrcsum r27, r8, r11, r0, ctx1
        ccrcsum r6, r19, r30, r0, ctx1
        sw r12, 128(r9)
        sw r13, 192(r9)
        sw r20, 132(r9)
        sw r21, 196(r9)
        sw r27, 136(r9)
        sw r28, 200(r9)
        sw r6, 140(r9)
        sw r7, 204(r9)
        addi r10, r10, 16
        bne r10, r15, lane

; Staged metadata with the tag, then a result or a drop per job
staged: vld v6, 128(r3)
        vld v7, 192(r3)
        vand.32 v8, v5, v23
        vslli.32 v9, v7, 16
        vor.32 v8, v8, v9
        txmeta v8, v6
        vand.32 v2, v1, v20
        vand.32 v10, v5, v25
        vcmp.ne.32 m4, v10, v22
        vsel v11, v24, v21, m4
        vor.32 v3, v2, v11

; A release waits for every DMA command, so wait on both tags first
        bne r31, r0, push
        dmwait r8, t0
        dmwait r11, t1
        or r29, r29, r8
        or r29, r29, r11
push:   txpush v3, v22, m1
        jmp batch
