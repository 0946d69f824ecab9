; CRC-32C and checksum of each job packet started at its frame's first beat
;
; The memory answers slowly, so the job DMA is still writing the packet into
; the ring when the CRC reader reaches its unwritten bytes, and the blocks wait
; there. Each result returns the packet whole, with the checksum in metadata
; bits 31:16, the CRC in 63:32 and the tag in 15:8.
;! jobs 4
;! job_length 6000 6000
;! job_start early
;! mem_ready_pct 30 30 30
;! mem_resp_pct 40 40
;! mem_latency 100 300
        crcctx ctx1, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 1
        msetl m2, r1
        li r2, 0x3FFFF
        li r3, 6000
        li r4, 0x03FFFFFF
        li r5, 0x68000000
        li r6, 0xFF00
        li r7, 4
        vbcst.32 v20, r4
        vbcst.32 v21, r5
        vbcst.32 v22, r0
        vbcst.32 v23, r6
        vbcst.32 v1, r0
        vbcst.32 v5, r0

; Next frame, taken at its first beat
spin:   rxpop v1, m2
        vext r8, v1, 0
        beq r8, r0, spin

; CRC and checksum of the whole packet at once
        and r9, r8, r2
        ccrc r10, r9, r3, ctx1
        csum r11, r9, r3, r0
        rxmeta v5, v1, 0, m2

; Staged metadata and one descriptor that sends the packet and releases it
        vand.32 v6, v5, v23
        vbcst.32 v7, r11
        vslli.32 v7, v7, 16
        vor.32 v6, v6, v7
        vbcst.32 v8, r10
        txmeta v6, v8, m2
        vand.32 v2, v1, v20
        vor.32 v2, v2, v21
        txpush v2, v22, m2
        addi r7, r7, -1
        bne r7, r0, spin
        halt
