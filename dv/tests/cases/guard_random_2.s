; Random program, seed 2, written by gen_random.py --guard
;! data 0x0 8192 random
;! data 0x2000 0x6000 random
;! data 0x8000 4096 zero
;! check 0x8000 4096
;! expect halt
        li r1, 0x0
        li r2, 0x8000
        vld v0, 0(r1)
        vld v1, 64(r1)
        vld v2, 128(r1)
        vld v3, 192(r1)
        vld v4, 256(r1)
        vld v5, 320(r1)
        vld v6, 384(r1)
        vld v7, 448(r1)
        vld v8, 512(r1)
        vld v9, 576(r1)
        vld v10, 640(r1)
        vld v11, 704(r1)
        vld v12, 768(r1)
        vld v13, 832(r1)
        vld v14, 896(r1)
        vld v15, 960(r1)
        vld v16, 1024(r1)
        vld v17, 1088(r1)
        vld v18, 1152(r1)
        vld v19, 1216(r1)
        vld v20, 1280(r1)
        vld v21, 1344(r1)
        vld v22, 1408(r1)
        vld v23, 1472(r1)
        vld v24, 1536(r1)
        vld v25, 1600(r1)
        vld v26, 1664(r1)
        vld v27, 1728(r1)
        vld v28, 1792(r1)
        vld v29, 1856(r1)
        vld v30, 1920(r1)
        vld v31, 1984(r1)
        vcmp.eq.8 m1, v1, v9
        vcmp.eq.16 m2, v2, v10
        vcmp.ne.32 m3, v3, v11
        vcmp.leu.16 m4, v4, v12
        vcmp.lt.32 m5, v5, v13
        vcmp.ne.32 m6, v6, v14
        vcmp.eq.32 m7, v7, v15
        vandi.32 v31, v30, 31
        vslli.32 v31, v31, 7
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        crcctx ctx1, 16, 0x1021, 0xFFFF, 0, 0, r20, r21
        crcctx ctx2, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        crcctx ctx3, 16, 0x8BB7, 0, 0, 0, r20, r21
        li r3, 162
        li r4, 441
        srai r22, r23, 17 | vldg v23, r2, v31, m5 | vand.8 v10, v11, v15, m3
        bltu r11, r28, l1
        srli r17, r22, 10 | sw r15, 1888(r2) | vfsh v22, v29, v29, r29, m5
        srli r25, r17, 19 | vst v26, 1277(r2), m3 | vsub.32 v4, v21, v0, m3
l1:
        mand m4, m0, m5 | ccrc r6, r1, r3, ctx0
        li r26, 0x62b4
        li r27, 194
        li r28, 0xd6
        sltu r7, r0, r22 | vst v18, 1381(r2), m7 | vguard v28, r26, r27, r28, ctx0, 1
        sra r14, r25, r9 | lh r30, 98(r1) | vfshi v8, v25, v31, 43, m5
        xor r23, r8, r3
        lui r7, 58287
        slt r30, r27, r17 | lhu r18, 454(r1) | vcmp.ltu.8 m1, v6, v1, m2 | vcupd v24, v13, m3
        sltiu r24, r3, -4 | sb r7, 2126(r2) | vsub.8 v23, v19, v1, m6
        min r20, r3, r26 | lw r24, 20(r1) | vcupd v4, v14, m7
        loopi 4, l2
        slti r17, r25, -22216 | sh r13, 3930(r2) | vcmp.lt.16 m4, v2, v31, m4
        slti r19, r31, 31298 | vld v5, 291(r1), m5 | vcupd v4, v5, m0
l2: vcupd v28, v11, m4
        bge r6, r21, l3
        lhu r11, 1654(r1) | vsll.32 v9, v29, v28, m0 | ccrc r22, r1, r4, ctx1
        sw r23, 1932(r2) | vsll.32 v5, v14, v12, m6 | vcupd v0, v20, m7
        slli r20, r11, 25 | vst v24, 3708(r2), m3 | vcmp.leu.32 m2, v17, v12, m7 | vcupd v11, v29, m3
l3:
        min r21, r4, r31 | sw r1, 1884(r2) | vmaxi.32 v22, v11, 8, m4
        sltiu r10, r0, -32530 | vld v24, 837(r2), m4 | mgetl r16, m5 | vcupd v25, v5, m3
        slli r22, r5, 14 | vld v17, 3922(r1), m1 | vcupd v23, v13, m5
        sh r8, 1888(r2) | vor.8 v13, v17, v20, m2 | vcupd v23, v11, m5
        blt.t r24, r25, l4
        vldg v20, r2, v31, m4 | vsel v4, v23, v19, m6
        sll r21, r5, r11 | lb r6, 684(r2) | vfshi v27, v0, v20, 49, m3 | vcupd v9, v23, m5
        vsts v13, r2, v31, m5 | vcupd v21, v12, m3
l4:
        and r17, r3, r9 | sh r20, 542(r2) | vcomp.16 v21, v25, m0 | vcupd v20, v5, m7
        addi r19, r24, -18579 | vld v7, 316(r1), m6 | csum r9, r1, r3, r11
        li r26, 0x798f
        li r27, 158
        li r28, 0x9e
        vguard v3, r26, r27, r28, ctx1, 7
        li r26, 0x87df
        li r27, 512
        li r28, 0x200
        vguard v13, r26, r27, r28, ctx0, 1
        sltiu r16, r25, -12926 | lbu r18, 1395(r2) | vsub.32 v25, v20, v19, m1
        vld v6, 2465(r1), m3 | csum r10, r1, r4, r30
        slli r13, r9, 12 | lw r31, 3124(r1) | viota.16 v29, m2 | vcupd v4, v26, m6
        vsel v17, v1, v13, m6
        sltiu r12, r27, 25909 | vsts v24, r2, v31, m7 | vandni.32 v30, v28, 19, m7
        addi r25, r8, 6445 | vcmp.le.32 m6, v3, v20, m4
        and r24, r8, r13 | vbcst.16 v28, r15, m7
        srai r12, r21, 26
        sh r29, 488(r2) | vadd.8 v24, v18, v13, m3 | vcupd v5, v0, m0
        slt r14, r6, r23 | vsts v31, r2, v31, m1 | vbcst.16 v14, r2, m0
        bltu.t r3, r9, l5
        vld v5, 1791(r1), m2 | vcupd v3, v22, m5
        sll r17, r6, r22 | vsts v17, r2, v31, m7 | vmaxi.16 v9, v1, 0, m5
        slti r7, r4, -8931 | vcupd v22, v11, m4
l5:
        li r26, 0x114e
        li r27, 2398
        li r28, 0x95e
        vguard v25, r26, r27, r28, ctx1, 1
        li r26, 0x6734
        li r27, 290
        li r28, 0x128
        max r19, r8, r29 | vsts v11, r2, v31, m7 | vandi.16 v28, v10, 1, m2 | vguard v16, r26, r27, r28, ctx3, 5
        slti r24, r16, 22674 | vst v22, 3074(r2), m0 | vsel v1, v27, v19, m0 | vcupd v17, v15, m7
        ori r20, r15, 37761 | vst v26, 449(r2), m3 | vsel v24, v7, v27, m7 | csum r18, r1, r4, r22
        bgeu.t r11, r26, l6
        lui r11, 40972 | sw r16, 2924(r2) | vsel v25, v2, v13, m7
        and r25, r20, r25 | vldg v5, r2, v31, m6 | vsrl.16 v6, v1, v22, m0
l6:
        vld v0, 2616(r2), m3 | csum r15, r1, r4, r31
        vld v15, 3462(r2), m5 | vcupd v13, v10, m0
        maxu r11, r12, r11 | lbu r10, 5(r1) | vadd.32 v12, v11, v17, m6
        sb r29, 311(r2) | vcupd v29, v4, m4
        beq.t r18, r18, l7
        addi r8, r26, 7623 | lh r7, 3208(r2) | vcupd v22, v19, m1
l7:
        lh r9, 1526(r1) | vminui.32 v8, v22, 12, m6
        and r10, r4, r3 | sh r22, 2772(r2) | vand.8 v4, v9, v7, m0 | vcupd v9, v19, m2
        li r26, 0x35c3
        li r27, 299
        li r28, 0x12b
        min r16, r27, r31 | vldg v7, r1, v31, m2 | vsra.8 v26, v14, v17, m1 | vguard v11, r26, r27, r28, ctx3, 4
        loopi 4, l8
l8: min r22, r15, r15 | sb r14, 1284(r2)
        li r26, 0x86c4
        li r27, 512
        li r28, 0x221
        vguard v10, r26, r27, r28, ctx1, 2
        addi r19, r29, 22560
        vst v9, 714(r2), m4 | vcomp.16 v14, v19, m6 | vcupd v18, v25, m2
        xori r20, r27, 9439 | lw r19, 2964(r2) | vcupd v30, v17, m2
        and r13, r13, r27 | vldg v24, r1, v31, m1 | vcupd v5, v23, m2
        li r5, 51575
        exsetr r5
        and r18, r19, r14 | vst v12, 2351(r2), m3 | vmin.32 v17, v16, v10, m0 | vcupd v3, v3, m7
        loopi 2, l9
        slli r7, r29, 28 | viota.32 v28, m0
        srl r18, r30, r8 | lbu r30, 1717(r1) | vcmp.ltu.8 m6, v1, v1, m5 | vcupd v21, v6, m0
l9: vfsh v1, v9, v1, r7, m4
        srli r9, r24, 0 | vfshi v27, v2, v17, 31, m1
        vld v0, 3914(r1), m1 | vsel v18, v21, v5, m3
        vor.8 v13, v24, v18, m0 | vcupd v23, v18, m4
        vcupd v22, v18, m6
        sltiu r9, r11, -4 | vld v30, 620(r1), m6 | vcupd v27, v12, m1
        vor.8 v20, v0, v2, m0
        andi r12, r15, 3532 | vcupd v1, v1, m2
        bne r14, r5, l10
        vldg v7, r1, v31, m4
        srai r20, r29, 0 | vsts v21, r2, v31, m1 | vcupd v7, v10, m3
        lb r21, 2441(r2) | vfshi v24, v14, v14, 56, m3
l10:
        slti r7, r29, -1438 | sw r3, 3076(r2) | vcomp.16 v25, v17, m7
        maxu r30, r10, r15 | csum r19, r1, r3, r8
        lh r31, 642(r1) | vxor.16 v5, v27, v10, m1
        slt r13, r13, r30 | sb r19, 157(r2) | vsrai.16 v13, v27, 10, m7 | vcupd v9, v7, m2
        li r26, 0x212f
        li r27, 343
        li r28, 0x189
        minu r16, r20, r3 | vldg v3, r1, v31, m5 | vguard v25, r26, r27, r28, ctx0, 1
        addi r19, r4, -524 | vcupd v0, v6, m6
        addi r24, r17, 561 | vandni.32 v22, v13, 18, m1 | vcupd v7, v21, m4
        loopi 1, l11
        vldg v16, r2, v31, m5 | vsubi.16 v29, v27, 9, m1
        ori r30, r5, 59229 | vsts v30, r2, v31, m0 | vcomp.8 v23, v26, m1
l11: slti r15, r2, -289 | sw r24, 1096(r2) | vcmp.lt.8 m2, v18, v0, m3 | vcupd v21, v24, m2
        li r26, 0x8fbb
        li r27, 16
        li r28, 0x10
        addi r19, r26, -5186 | lhu r23, 1962(r2) | vcomp.32 v14, v27, m3 | vguard v17, r26, r27, r28, ctx3, 2
        li r5, 31094
        exsetr r5
        sll r14, r16, r19 | vsel v3, v5, v6, m2
        vcmp.ltu.8 m2, v28, v21, m2 | vcupd v21, v18, m2
        vld v11, 2443(r1), m5 | vmax.32 v8, v17, v23, m6 | csum r17, r1, r3, r27
        vcupd v15, v4, m0
        andi r21, r0, 8937 | sh r19, 736(r2) | vand.32 v0, v29, v1, m6 | csum r9, r1, r4, r14
        li r26, 0x31f7
        li r27, 56
        li r28, 0x38
        and r21, r13, r4 | lbu r12, 2828(r2) | vcomp.8 v11, v28, m1 | vguard v9, r26, r27, r28, ctx3, 1
        lhu r19, 564(r2) | vsel v27, v29, v8, m4 | vcupd v9, v25, m5
        li r26, 0xf2f
        li r27, 4096
        li r28, 0x1010
        slti r13, r22, 4 | vguard v29, r26, r27, r28, ctx0, 7
        sltiu r10, r9, -5114
        srl r10, r0, r1 | lh r23, 420(r1)
        nop
        addi r16, r2, -15615 | vsts v15, r2, v31, m7
        lb r17, 3200(r2) | vshuf.32 v7, v14, v24, m5 | csum r20, r1, r3, r9
        li r26, 0x3952
        li r27, 512
        li r28, 0x210
        vguard v4, r26, r27, r28, ctx2, 8
        li r26, 0x34c3
        li r27, 512
        li r28, 0x208
        slti r17, r9, -4 | vsub.16 v18, v10, v2, m6 | vguard v19, r26, r27, r28, ctx1, 7
        srl r24, r3, r15 | vld v21, 2317(r1), m7
        srai r8, r4, 30 | vld v23, 1184(r2), m7 | mgetl r10, m4
        srli r9, r22, 16
        lw r19, 3860(r2) | vcomp.8 v1, v28, m2
        minu r23, r15, r4 | vld v9, 2180(r1), m7 | vcupd v4, v9, m7
        li r26, 0x613a
        li r27, 3
        li r28, 0xb
        addi r6, r22, 422 | vguard v1, r26, r27, r28, ctx3, 5
        max r29, r29, r1 | vst v28, 1363(r2), m2 | vshuf.32 v18, v20, v17, m2 | vcupd v19, v3, m4
        vld v18, 321(r1), m2 | vcupd v4, v16, m7
        andi r31, r17, 13665 | vld v2, 3988(r1), m6 | vsll.16 v29, v18, v29, m5
        sltiu r21, r12, 4 | vld v7, 2185(r2), m2 | vmax.16 v25, v20, v0, m6
        lb r6, 105(r2) | vfshi v24, v27, v14, 4, m2 | vcupd v28, v11, m3
        slti r9, r4, 2683 | vld v27, 2676(r1), m1 | vmin.32 v28, v5, v26, m2 | ccrc r31, r1, r4, ctx3
        lhu r6, 558(r1) | vsll.16 v27, v23, v10, m3 | vcupd v26, v12, m6
        minu r23, r12, r21 | sb r7, 4011(r2) | vcupd v28, v6, m1
        sh r13, 2146(r2)
        maxu r18, r16, r3 | vmin.32 v29, v22, v17, m3 | csum r20, r1, r3, r29
        addi r23, r31, 4469 | vldg v0, r1, v31, m2
        sub r23, r22, r5 | vst v14, 3437(r2), m6 | vfsh v15, v26, v3, r22, m2
        ori r11, r25, 22778 | vst v14, 845(r2), m1 | vmax.8 v2, v6, v15, m7
        or r6, r18, r15 | vldg v1, r2, v31, m7 | vfsh v30, v11, v27, r2, m2
        srl r10, r4, r19 | lb r22, 3133(r2) | vfsh v22, v9, v21, r5, m6 | csum r14, r1, r3, r15
        vst v24, 2659(r2), m5
        lhu r24, 3796(r1) | vsel v25, v12, v5, m6
        sub r15, r15, r8 | vld v5, 3990(r2), m2 | csum r21, r1, r3, r27
        addi r20, r10, 11412 | vst v31, 2642(r2), m3
        sll r20, r18, r5 | vsts v11, r2, v31, m2
        addi r20, r19, -25867 | vcupd v26, v22, m7
        loopi 1, l12
        xori r12, r17, 59264 | vmaxu.16 v18, v21, v23, m0 | vcupd v1, v16, m3
        ori r6, r13, 23939 | sw r30, 3132(r2) | vcmp.lt.8 m2, v21, v7, m3 | vcupd v2, v9, m0
l12: slti r7, r15, -5 | vsts v16, r2, v31, m3 | vsrai.16 v30, v15, 14, m5 | vcupd v9, v10, m4
        li r5, 0xFFFF
        exsetr r5
        maxu r17, r13, r27 | lbu r9, 3147(r2) | vsub.16 v0, v29, v9, m7 | vcupd v18, v14, m1
        maxu r21, r17, r15 | sw r20, 1504(r2) | vxor.16 v11, v6, v29, m0 | vcupd v29, v9, m2
        nop
        minu r22, r31, r14 | vminu.16 v16, v2, v24, m7
        slli r24, r20, 28 | vld v25, 364(r1), m7
        vsts v7, r2, v31, m5 | vmin.16 v16, v10, v6, m2 | vcupd v18, v24, m5
        vxor.32 v7, v5, v13, m5 | vcupd v16, v18, m1
        or r6, r7, r28 | vld v6, 3485(r2), m7 | vbcst.16 v4, r24, m5 | csum r15, r1, r4, r6
        sb r1, 141(r2)
        slt r21, r22, r13 | vxori.16 v22, v21, 27, m6
        vandn.8 v30, v24, v31, m7 | vcupd v14, v22, m1
        sltiu r29, r30, -11866 | vshuf.8 v8, v3, v10, m1
        srl r8, r6, r16 | vsts v13, r2, v31, m6 | vshuf.16 v7, v2, v31, m2
        vminu.8 v29, v0, v1, m7
        slli r6, r15, 31 | vld v1, 2541(r2), m7
        li r26, 0x8484
        li r27, 512
        li r28, 0x200
        slti r25, r1, 3 | vfshi v13, v8, v31, 52, m6 | vguard v5, r26, r27, r28, ctx0, 4
        exset m1
        and r11, r2, r7 | vst v8, 2386(r2), m0 | vcupd v26, v13, m2
        li r5, 0xFFFF
        exsetr r5
        xor r18, r6, r8 | vcupd v19, v4, m5
        lw r25, 3768(r2) | vsub.32 v25, v5, v24, m3
        vld v0, 3321(r2), m2 | mgetl r31, m6 | vcupd v17, v26, m6
        srl r16, r19, r30 | vldg v7, r2, v31, m1 | vcmp.eq.16 m2, v28, v10, m2
        loopi 3, l13
l13: sltiu r23, r26, -4832 | ccrc r19, r1, r3, ctx1
        slti r30, r17, -3 | csum r20, r1, r4, r1
        add r19, r7, r1 | lh r9, 3762(r2) | vxor.32 v9, v18, v0, m3 | vcupd v6, v4, m3
        li r26, 0x8444
        li r27, 340
        li r28, 0x154
        vst v31, 811(r2), m1 | vshuf.8 v11, v25, v23, m0 | vguard v26, r26, r27, r28, ctx3, 7
        andi r21, r1, 20108 | vcupd v30, v0, m4
        add r29, r16, r13 | vcupd v6, v14, m3
        lb r23, 3163(r2) | vbcst.32 v2, r31, m0 | vcupd v29, v10, m2
        li r26, 0x8417
        li r27, 205
        li r28, 0x18a
        addi r16, r22, 15601 | lb r13, 44(r1) | mor m2, m3, m4 | vguard v0, r26, r27, r28, ctx0, 3
        xori r30, r26, 17345 | vsll.16 v29, v25, v7, m7 | vcupd v3, v11, m3
        add r7, r9, r16 | vldg v4, r2, v31, m4 | vsrl.16 v5, v19, v8, m6 | vcupd v10, v1, m3
        and r15, r31, r15 | vst v12, 2398(r2), m4 | vfsh v21, v22, v21, r21, m1 | vcupd v29, v4, m1
        sb r13, 1428(r2) | vcupd v13, v8, m7
        or r20, r19, r22 | sw r25, 128(r2) | vcupd v3, v7, m0
        bgeu r22, r26, l14
        vcupd v23, v28, m5
l14:
        blt r18, r8, l15
        addi r31, r6, -1426 | vld v20, 1846(r2), m0 | vcupd v30, v31, m4
        sltiu r11, r10, 5 | lb r14, 1323(r2)
l15:
        vst v25, 3959(r2), m4 | vminui.16 v6, v30, 31, m6
        vld v5, 1046(r1), m3 | vcomp.16 v2, v1, m7
        lw r31, 456(r1) | vcmp.leu.32 m3, v14, v16, m6
        min r20, r24, r12 | vst v23, 53(r2), m6 | vcupd v4, v28, m5
        lw r29, 84(r2) | vcomp.16 v7, v17, m3
        sw r6, 2828(r2)
        slt r21, r21, r3 | vldg v7, r1, v31, m0 | vfshi v6, v20, v22, 38, m2 | ccrc r20, r1, r4, ctx0
        slti r19, r23, 4
        bge.t r14, r6, l16
        min r23, r22, r21 | vcupd v22, v10, m1
        maxu r21, r21, r18 | vldg v7, r2, v31, m1 | ccrc r20, r1, r3, ctx1
        sltu r8, r6, r12 | vmaxu.8 v5, v31, v30, m6
l16:
        vldg v1, r1, v31, m6 | vandn.8 v8, v24, v18, m1
        li r26, 0x8305
        li r27, 512
        li r28, 0x210
        srai r14, r17, 9 | vcmp.leu.8 m6, v12, v25, m7 | vguard v15, r26, r27, r28, ctx0, 5
        max r24, r28, r31 | vld v28, 2743(r2), m7 | vadd.8 v18, v7, v24, m0
        slti r21, r1, 18800 | sb r2, 2856(r2) | ccrc r11, r1, r3, ctx0
        sb r8, 1268(r2) | vbcst.32 v23, r9, m0 | ccrc r29, r1, r3, ctx1
        xori r30, r16, 62684 | vsll.32 v4, v30, v28, m4
        max r14, r23, r13 | vor.16 v27, v11, v14, m0 | vcupd v26, v29, m7
        nop
        slti r15, r17, -5 | vsts v20, r2, v31, m7 | vcmp.leu.16 m2, v12, v7, m0
        li r26, 0x899b
        li r27, 512
        li r28, 0x208
        vguard v14, r26, r27, r28, ctx2, 2
        xori r19, r31, 35464 | vshuf.32 v5, v2, v18, m2
        bge.t r28, r27, l17
        xori r10, r20, 55706 | lhu r24, 3704(r1) | vminu.16 v27, v30, v25, m7 | vcupd v0, v18, m2
l17:
        blt.t r19, r30, l18
        vcomp.16 v30, v0, m0 | vcupd v25, v15, m4
l18:
        vld v26, 3010(r1), m6 | vcmp.eq.8 m1, v7, v26, m4
        lui r25, 65407 | vmaxi.16 v26, v7, 21, m5 | vcupd v15, v17, m0
        bltu.t r23, r15, l19
        nop
        sb r16, 3438(r2) | vsll.32 v1, v22, v27, m1
        vshuf.8 v6, v9, v5, m2 | vcupd v13, v9, m0
l19:
        sw r8, 668(r2) | vsrl.8 v22, v12, v14, m4 | vcupd v7, v22, m3
        maxu r31, r7, r13 | lb r14, 3282(r1) | vsrl.8 v1, v9, v4, m5 | csum r17, r1, r3, r31
        slt r20, r27, r18 | lb r19, 2633(r1) | vcupd v17, v19, m0
        sh r17, 1188(r2) | vcupd v29, v12, m5
        lui r10, 56531 | lw r14, 908(r1) | vmin.8 v5, v6, v14, m7
        vsts v16, r2, v31, m3 | vsel v12, v3, v30, m6 | ccrc r8, r1, r4, ctx0
        bge.t r2, r22, l20
        sltu r8, r12, r15 | lbu r7, 2773(r1) | viota.32 v11, m6 | vcupd v14, v1, m0
        sb r18, 717(r2) | vfshi v17, v8, v26, 20, m4 | ccrc r17, r1, r3, ctx3
        lui r22, 4196 | vld v25, 1966(r2), m3
l20:
        vld v7, 897(r2), m5
        sub r7, r25, r4 | vfshi v25, v0, v16, 47, m4
        maxu r14, r0, r21 | sh r24, 2544(r2) | vminui.8 v18, v18, 7, m4 | vcupd v21, v13, m0
        nop
        sltiu r12, r5, 4 | sw r28, 660(r2) | vadd.16 v25, v0, v15, m0
        lui r10, 7990 | vaddi.32 v0, v7, 28, m6
        li r26, 0x4811
        li r27, 45
        li r28, 0x62
        vld v20, 2277(r2), m1 | vguard v29, r26, r27, r28, ctx0, 5
        slt r14, r20, r14 | vst v14, 944(r2), m1 | vcupd v28, v26, m3
        li r26, 0x6b7b
        li r27, 30
        li r28, 0x45
        vguard v21, r26, r27, r28, ctx2, 4
        vldg v18, r2, v31, m6 | vcupd v16, v2, m2
        addi r15, r7, -8063 | vldg v22, r1, v31, m3 | vcmp.le.16 m3, v5, v15, m1 | vcupd v6, v30, m5
        min r17, r29, r25 | vld v28, 2309(r2), m2 | vsll.32 v29, v16, v30, m7 | csum r20, r1, r3, r18
        slti r10, r12, 2667 | vcomp.16 v5, v15, m7 | vcupd v22, v4, m3
        vld v19, 802(r2), m5 | vcomp.8 v14, v31, m7
        andi r23, r23, 33627 | csum r31, r1, r3, r28
        loopi 3, l21
l21: vst v12, 819(r2), m0 | ccrc r17, r1, r3, ctx3
        srl r7, r2, r20 | vld v9, 1601(r2), m5 | vcupd v16, v19, m2
        loopi 4, l22
        srl r25, r18, r8 | vshuf.16 v1, v31, v10, m6
        vsel v1, v1, v26, m2
        lui r30, 4993 | vldg v1, r2, v31, m4 | viota.32 v9, m2 | csum r16, r1, r3, r13
l22: xori r9, r6, 40257
        xor r13, r31, r24 | lh r15, 1076(r2) | vmaxu.8 v23, v23, v20, m4
        sb r29, 3800(r2) | mandn m2, m0, m5
        nop
        min r17, r16, r4 | vcupd v21, v16, m1
        beq.t r25, r2, l23
        slti r29, r27, 3 | vsrl.32 v18, v15, v8, m6 | vcupd v17, v7, m3
        vcupd v0, v17, m0
l23:
        srai r14, r2, 7 | vld v26, 2906(r1), m1 | vandn.8 v3, v25, v18, m7 | vcupd v14, v19, m1
        vldg v8, r2, v31, m3 | vsub.16 v4, v4, v18, m2 | vcupd v1, v6, m1
        loopi 1, l24
        slti r11, r14, 15048 | vld v8, 3630(r1), m6 | vcupd v3, v12, m6
        slli r25, r28, 19 | vldg v26, r2, v31, m0 | mand m2, m5, m2 | vcupd v30, v30, m3
        minu r31, r12, r1 | lbu r29, 2732(r2) | vfsh v12, v18, v19, r18, m0 | csum r6, r1, r3, r18
        vfshi v12, v14, v1, 45, m6
l24: addi r15, r24, -14598 | sw r30, 2640(r2) | vsel v24, v24, v23, m1
        li r26, 0x4a08
        li r27, 512
        li r28, 0x208
        ori r31, r4, 27732 | vmax.32 v14, v6, v12, m5 | vguard v1, r26, r27, r28, ctx1, 3
        and r7, r11, r25 | vmaxi.16 v15, v23, 15, m3 | vcupd v19, v24, m6
        slti r17, r15, -2 | vld v24, 2373(r2), m2 | vmaxu.16 v20, v0, v9, m5 | vcupd v9, v2, m1
        lh r6, 1874(r2) | ccrc r10, r1, r3, ctx0
        slli r23, r29, 8 | vcupd v25, v2, m0
        add r23, r21, r6 | vcmp.eq.8 m4, v30, v13, m5
        bge.t r22, r4, l25
        vmaxu.32 v19, v27, v19, m0 | ccrc r30, r1, r4, ctx1
        slli r15, r12, 11 | lh r9, 4064(r1) | vmin.32 v10, v24, v8, m0
        vbcst.8 v12, r28, m0 | csum r25, r1, r4, r21
l25:
        slti r12, r18, 3 | lw r19, 2404(r1) | vfshi v20, v2, v5, 51, m0
        sll r8, r5, r15 | sw r3, 3152(r2) | vmax.16 v2, v18, v11, m0 | vcupd v21, v3, m7
        vsel v9, v18, v4, m3 | vcupd v29, v14, m5
        lbu r6, 3501(r1) | vbcst.16 v26, r4, m5
        xor r6, r28, r14 | lh r9, 3968(r1) | vfsh v11, v10, v31, r14, m2
        slli r30, r27, 24 | vst v30, 1246(r2), m2 | vcmp.le.16 m5, v2, v13, m0 | ccrc r16, r1, r4, ctx1
        loopi 2, l26
        slti r20, r12, 5 | vld v6, 1284(r1), m1 | mor m2, m2, m7
        xor r20, r2, r11 | lw r30, 2848(r1) | vshuf.32 v17, v22, v5, m7 | vcupd v29, v28, m6
l26: lh r18, 1336(r2) | vfshi v9, v23, v15, 32, m5 | vcupd v15, v4, m3
        sw r31, 3232(r2)
        li r26, 0x29
        li r27, 451
        li r28, 0x1d3
        srli r11, r22, 4 | sh r16, 2904(r2) | vguard v11, r26, r27, r28, ctx2, 4
        addi r30, r15, 25007 | vsts v11, r2, v31, m3 | vmax.8 v10, v12, v16, m4
        sll r30, r27, r8 | vst v22, 2637(r2), m0 | vcomp.8 v14, v13, m4
        and r16, r23, r18 | lw r29, 196(r2) | vcomp.32 v22, v31, m4 | csum r9, r1, r4, r13
        slt r9, r10, r24 | sh r13, 3306(r2) | vmaxu.16 v4, v12, v11, m6
        li r26, 0x837c
        li r27, 409
        li r28, 0x199
        sub r15, r28, r18 | sw r13, 340(r2) | vcmp.leu.16 m3, v19, v26, m7 | vguard v12, r26, r27, r28, ctx0, 6
        lhu r9, 548(r2) | vcmp.leu.16 m5, v30, v26, m6 | vcupd v24, v13, m6
        lb r24, 740(r2) | vfshi v30, v26, v29, 18, m2 | csum r10, r1, r3, r12
        slti r19, r29, -3 | vst v1, 1717(r2), m1 | vcmp.ne.32 m3, v10, v16, m0 | vcupd v18, v5, m0
        loopi 1, l27
        or r23, r6, r23 | vsra.8 v0, v18, v31, m7
l27: vst v18, 1841(r2), m0 | vcupd v17, v26, m6
        srai r6, r25, 29 | vst v24, 290(r2), m2 | vsel v10, v23, v26, m7
        sb r9, 3838(r2) | vand.16 v29, v6, v18, m1 | vcupd v9, v1, m4
        slti r7, r22, 5 | lh r17, 290(r1) | vsel v27, v10, v0, m5 | vcupd v2, v25, m3
        loopi 3, l28
        lui r21, 25535 | vcupd v5, v19, m2
        maxu r30, r14, r15 | sw r30, 852(r2) | vcupd v19, v16, m2
        vsts v2, r2, v31, m5 | vshuf.8 v12, v0, v5, m5 | vcupd v7, v27, m7
        vcomp.8 v16, v17, m7 | vcupd v15, v27, m4
l28: sub r20, r12, r25 | vst v22, 1891(r2), m0 | vcupd v13, v26, m1
        slti r11, r26, 7464 | lb r6, 949(r2) | vcupd v17, v31, m5
        li r26, 0x18db
        li r27, 237
        li r28, 0xed
        sub r8, r31, r16 | vsts v16, r2, v31, m7 | vsel v26, v27, v11, m5 | vguard v1, r26, r27, r28, ctx0, 4
        vmax.32 v27, v8, v3, m2
        andi r10, r4, 9293 | lh r15, 496(r1) | vcupd v4, v0, m5
        slti r24, r12, -5257
        add r12, r20, r17 | lhu r10, 2256(r2) | ccrc r18, r1, r4, ctx0
        li r26, 0x81bb
        li r27, 362
        li r28, 0x17a
        vst v31, 112(r2), m3 | vguard v27, r26, r27, r28, ctx3, 8
        sw r18, 3308(r2) | vcmp.ltu.16 m6, v7, v22, m3 | vcupd v4, v21, m0
        exset m6
        minu r11, r13, r18 | vsts v23, r2, v31, m4 | vcupd v23, v19, m1
        vld v5, 2906(r2), m2 | vsel v28, v29, v6, m0
        addi r20, r30, 5803 | lbu r11, 737(r1) | vor.8 v1, v2, v6, m1 | vcupd v5, v20, m5
        slli r12, r2, 17 | vst v29, 194(r2), m0 | vshuf.16 v27, v12, v13, m2 | vcupd v21, v24, m6
        srl r15, r15, r4 | vcupd v28, v11, m2
        li r26, 0x81c7
        li r27, 512
        li r28, 0x200
        sra r11, r25, r18 | vldg v24, r2, v31, m3 | vguard v6, r26, r27, r28, ctx1, 7
        dbset r30
        sub r24, r9, r29 | lh r18, 3658(r2) | mgetl r17, m6 | vcupd v2, v29, m4
        max r14, r28, r17 | lb r20, 3964(r2) | vcupd v16, v19, m2
        li r26, 0x1533
        li r27, 1866
        li r28, 0x777
        sltu r20, r31, r27 | vld v3, 1579(r1), m6 | vshuf.32 v25, v31, v23, m3 | vguard v18, r26, r27, r28, ctx2, 3
        vcupd v21, v2, m2
        sll r22, r2, r30 | vst v6, 2733(r2), m1 | vxor.16 v20, v5, v6, m2 | vcupd v7, v23, m4
        sll r13, r15, r30
        loopi 1, l29
        slti r11, r0, -3 | viota.16 v13, m4 | vcupd v4, v15, m6
        slt r19, r31, r15 | lh r9, 2692(r2) | mgetl r16, m6 | vcupd v27, v1, m4
        sub r24, r28, r0 | vor.16 v6, v21, v13, m0 | vcupd v21, v2, m7
        lbu r11, 1664(r2) | vfshi v8, v19, v20, 53, m0 | csum r14, r1, r3, r15
l29: vst v1, 179(r2), m5
        sll r6, r17, r15 | vbcst.32 v15, r17, m1 | vcupd v13, v24, m1
        sltiu r25, r10, 11263 | vld v19, 31(r2), m4 | vcupd v3, v24, m4
        vfshi v8, v31, v8, 1, m3
        beq r10, r14, l30
        lh r11, 1250(r1) | vcupd v2, v24, m2
        slli r13, r0, 8 | lb r20, 1105(r2) | vcmp.eq.16 m7, v19, v5, m5 | ccrc r11, r1, r3, ctx0
        srli r8, r20, 4 | sw r6, 1508(r2) | vbcst.8 v4, r8, m7 | vcupd v9, v20, m0
l30:
        bgeu r22, r27, l31
        sltiu r16, r21, -17667
        lui r19, 42327 | vldg v8, r1, v31, m4 | vcupd v9, v17, m6
        vst v12, 1588(r2), m7 | vcmp.eq.16 m7, v2, v27, m3
l31:
        vldg v9, r1, v31, m1
        vld v30, 3853(r1), m2 | vmin.32 v7, v27, v12, m1 | vcupd v22, v29, m0
        sra r12, r21, r3 | lbu r19, 210(r2) | vcupd v28, v23, m5
        vsel v29, v17, v30, m3 | vcupd v13, v7, m3
        or r19, r10, r21 | vcupd v30, v9, m5
        andi r20, r23, 44919 | vld v26, 1143(r2), m3 | vmaxu.32 v9, v29, v20, m0 | ccrc r31, r1, r3, ctx1
        li r26, 0x3d10
        li r27, 4096
        li r28, 0x1025
        srli r7, r30, 25 | vldg v6, r1, v31, m6 | vguard v1, r26, r27, r28, ctx2, 4
        slti r8, r25, 2 | lb r23, 3247(r1) | vcmp.le.16 m5, v4, v27, m3 | vcupd v5, v13, m5
        add r6, r9, r11 | vldg v4, r1, v31, m3 | vcupd v14, v10, m3
        or r14, r10, r26 | vldg v1, r2, v31, m1
        slti r17, r17, -7191 | vld v27, 431(r1), m1 | vcupd v22, v10, m3
        or r18, r15, r2 | vld v27, 3613(r1), m0 | vsrl.8 v24, v7, v15, m4
        sh r15, 3750(r2) | vminu.32 v27, v24, v28, m6
        addi r29, r16, 310 | ccrc r24, r1, r4, ctx3
        andi r18, r3, 32588 | vcupd v28, v9, m6
        nop
        lui r21, 26456 | vst v7, 2149(r2), m4
        slli r29, r8, 11 | lhu r14, 3818(r1)
        vst v9, 2009(r2), m3 | vsel v23, v22, v21, m7
        lb r31, 1143(r2) | vmax.8 v2, v20, v22, m4
        sub r21, r11, r17 | vsts v13, r2, v31, m0 | vcupd v10, v31, m2
        loopi 1, l32
        sltiu r8, r24, 2 | sw r3, 2584(r2) | vfsh v15, v29, v31, r27, m3
        vext r6, v29, 5
        vld v17, 104(r1), m7 | vfshi v27, v19, v0, 3, m5 | vcupd v7, v23, m1
l32: vsts v23, r2, v31, m7
        li r26, 0x8aa7
        li r27, 80
        li r28, 0x60
        sub r10, r18, r3 | sh r16, 3794(r2) | vguard v13, r26, r27, r28, ctx1, 8
        vsts v11, r2, v31, m0 | vandn.16 v25, v28, v25, m6 | vcupd v9, v28, m6
        slt r24, r28, r1 | sh r25, 612(r2) | mor m1, m1, m5 | vcupd v2, v13, m3
        minu r15, r2, r0 | lhu r12, 3734(r2) | vcomp.16 v15, v2, m0 | vcupd v17, v8, m5
        andi r22, r28, 46659 | vbcst.32 v7, r2, m0
        maxu r17, r31, r25 | sh r1, 3108(r2) | vsra.32 v15, v27, v9, m2
        vcupd v3, v24, m7
        nop
        loopi 0, l33
        xori r6, r22, 33210 | vldg v4, r2, v31, m3 | vcupd v7, v10, m4
        sh r25, 2840(r2) | vbcst.8 v9, r8, m3 | vcupd v3, v3, m4
        vld v27, 3414(r1), m1 | vminu.8 v2, v23, v0, m2
        sltiu r17, r11, -5 | vldg v6, r2, v31, m6 | vmin.8 v5, v25, v10, m2 | vcupd v9, v3, m2
l33: sh r27, 3830(r2) | vsra.8 v24, v22, v7, m3
        vcmp.ne.8 m4, v16, v13, m1 | vcupd v23, v13, m0
        sltiu r29, r22, 4 | mgetl r12, m6 | vcupd v2, v23, m1
        add r15, r2, r14 | vmin.16 v11, v21, v27, m4
        sll r6, r4, r17 | lbu r19, 3274(r2) | vor.32 v16, v19, v26, m5
        halt
