; Guard results through the scoreboard: readers and writers of vd right behind the guard
;! data 0x0 0x4000 random
;! data 0x18000 0x800 zero
;! check 0x18000 0x800
        crcctx ctx0, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        crcctx ctx1, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r9, 0x18000
        li r1, 0x100
        li r2, 512
        li r3, 528
        vld v20, 0(r0)
        vld v21, 64(r0)
        vld v13, 192(r0)
; vector readers in the next bundle
        vguard v3, r1, r2, r3, ctx0, 4
        vadd.32 v4, v3, v3
        vguard v5, r1, r2, r3, ctx1, 8
        vst v5, 0(r9)
        vguard v6, r1, r2, r3, ctx0, 2
        vext r10, v6, 1
        vguard v7, r1, r2, r3, ctx1, 1
        vcupd v7, v20
; writers of vd in the next bundle
        vguard v8, r1, r2, r3, ctx0, 8
        vld v8, 128(r0)
        vguard v11, r1, r2, r3, ctx0, 8
        vadd.32 v11, v20, v21
        vguard v12, r1, r2, r3, ctx1, 8
        vguard v12, r1, r2, r3, ctx0, 1
; a reader beside the guard sees the old value, with no wait
        vguard v13, r1, r2, r3, ctx0, 3 | vadd.32 v14, v13, v20 | vld v15, 0(r1)
        vadd.32 v16, v13, v14
; guard and CRC results in issue order
        ccrc r11, r1, r2, ctx1
        vguard v17, r1, r2, r3, ctx1, 8
        ccrc r12, r1, r3, ctx1
        add r13, r11, r12
        vext r14, v17, 7
; operands written just ahead: slot 0, a load and a CRC result
        addi r15, r1, 0x40
        vguard v18, r15, r2, r3, ctx0, 5
        lw r16, 0(r9)
        andi r16, r16, 0x3FF
        addi r16, r16, 1
        vguard v19, r1, r16, r16, ctx1, 4
        ccrc r17, r1, r2, ctx1
        andi r17, r17, 0xFFF
        vguard v22, r17, r2, r3, ctx0, 2
        vst v4, 64(r9)
        vst v6, 128(r9)
        vst v7, 192(r9)
        vst v8, 256(r9)
        vst v11, 320(r9)
        vst v12, 384(r9)
        vst v14, 448(r9)
        vst v16, 512(r9)
        vst v18, 576(r9)
        vst v19, 640(r9)
        vst v22, 704(r9)
        sw r10, 768(r9)
        sw r13, 772(r9)
        sw r14, 776(r9)
        halt
