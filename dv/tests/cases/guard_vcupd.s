; vcupd in ID at every cycle around a guard write on the shared vector write port (PR-01)
;! data 0x0 0x3000 random
;! data 0x18000 0x1000 zero
;! check 0x18000 0x1000
        crcctx ctx0, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        crcctx ctx1, 16, 0x8BB7, 0, 0, 0, r20, r21
        li r9, 0x18000
        li r1, 0x40
        li r2, 64
        li r3, 80
        vld v10, 0(r0)
        vld v11, 64(r0)
        vld v12, 128(r0)
        vld v13, 192(r0)
        vld v14, 256(r0)
        vld v15, 320(r0)
        vld v16, 384(r0)
        vld v17, 448(r0)
        vld v18, 512(r0)
        vld v19, 576(r0)
; one vcupd 0 to 47 bundles behind a short guard
        li r7, 0
        loopi 48, sweep_end
        vguard v3, r1, r2, r3, ctx0, 2
        loop r7, delay_end
delay_end: addi r8, r8, 1
        vcupd v10, v11
        addi r7, r7, 1
        vadd.32 v20, v3, v10
sweep_end: vst v20, 0(r9) | addi r9, r9, 64
; a vcupd in every bundle while a guard of eight 512-byte blocks runs
        li r4, 512
        li r5, 528
        vguard v4, r1, r4, r5, ctx0, 8
        loopi 16, stream_end
        vcupd v12, v11
        vcupd v13, v11
        vcupd v14, v11
        vcupd v15, v11
        vcupd v16, v11
        vcupd v17, v11
        vcupd v18, v11
stream_end: vcupd v19, v11
        vst v4, 0(r9)
; guards of one byte and of one block between vcupd bundles, several in flight
        li r5, 1
        loopi 12, mixed_end
        vguard v5, r1, r5, r5, ctx1, 1
        vcupd v12, v11
        vguard v6, r1, r4, r4, ctx1, 1
        vcupd v13, v11
        vcupd v14, v11
        vguard v7, r1, r5, r5, ctx0, 8
        vcupd v15, v11
        vguard v8, r1, r2, r3, ctx1, 3
        vcupd v16, v11
        vcupd v17, v11
        vcupd v18, v11
mixed_end: vcupd v19, v11 | vadd.32 v21, v5, v6
        vst v5, 64(r9)
        vst v6, 128(r9)
        vst v7, 192(r9)
        vst v8, 256(r9)
        vst v10, 320(r9)
        vst v12, 384(r9)
        vst v13, 448(r9)
        vst v14, 512(r9)
        vst v15, 576(r9)
        vst v16, 640(r9)
        vst v17, 704(r9)
        vst v18, 768(r9)
        vst v19, 832(r9)
        vst v21, 896(r9)
        halt
