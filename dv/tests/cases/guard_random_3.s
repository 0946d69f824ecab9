; Random program, seed 3, written by gen_random.py --guard
;! data 0x0 8192 random
;! data 0x2000 0x6000 random
;! data 0x8000 4096 zero
;! check 0x8000 4096
;! expect fault RANGE 3
;! resume 3968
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
        vcmp.ne.16 m1, v1, v9
        vcmp.ltu.16 m2, v2, v10
        vcmp.leu.32 m3, v3, v11
        vcmp.eq.32 m4, v4, v12
        vcmp.eq.16 m5, v5, v13
        vcmp.lt.32 m6, v6, v14
        vcmp.ne.8 m7, v7, v15
        vandi.32 v31, v30, 31
        vslli.32 v31, v31, 7
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        crcctx ctx1, 16, 0x1021, 0xFFFF, 0, 0, r20, r21
        crcctx ctx2, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        crcctx ctx3, 16, 0x8BB7, 0, 0, 0, r20, r21
        li r3, 481
        li r4, 553
        sltiu r10, r14, -30783 | lb r24, 3195(r2) | vcupd v24, v27, m6
        lui r10, 4703 | vcupd v19, v26, m6
        maxu r13, r21, r1 | vbcst.16 v20, r7, m4
        add r8, r26, r9 | vfshi v2, v2, v24, 35, m5 | vcupd v19, v0, m1
        bne r26, r18, l1
        vsts v21, r2, v31, m5 | mgetl r25, m6
        ori r14, r27, 57336 | vld v21, 3229(r1), m6 | vandn.16 v24, v8, v3, m5 | vcupd v17, v31, m0
        lui r6, 59809 | vmaxu.16 v11, v20, v23, m4 | vcupd v1, v8, m4
l1:
        min r16, r11, r27 | vsel v14, v28, v10, m1 | csum r24, r1, r3, r7
        li r26, 0x89e8
        li r27, 251
        li r28, 0x1a9
        sll r22, r17, r29 | lhu r24, 3770(r1) | vsrl.32 v30, v27, v14, m0 | vguard v18, r26, r27, r28, ctx2, 4
        slli r24, r18, 2 | vminui.16 v12, v27, 7, m0
        slti r19, r3, 29779 | lbu r13, 2189(r1) | vcmp.le.16 m6, v17, v8, m0
        sh r0, 1322(r2) | vshuf.16 v2, v7, v3, m1 | vcupd v5, v31, m5
        bge.t r24, r19, l2
        sb r0, 2275(r2) | vmin.16 v5, v11, v2, m5 | vcupd v2, v27, m0
        sltiu r31, r20, -30419 | vbcst.8 v4, r1, m6 | vcupd v16, v7, m7
l2:
        sltiu r22, r24, -19251 | vst v30, 587(r2), m3 | mand m3, m0, m1 | vcupd v18, v19, m1
        li r26, 0x2e30
        li r27, 13
        li r28, 0x15
        vguard v25, r26, r27, r28, ctx0, 4
        dbset r25
        lui r18, 21052 | vld v30, 2633(r1), m6 | vext r11, v31, 6
        srai r23, r18, 17 | sh r24, 1962(r2) | csum r21, r1, r3, r26
        sltiu r20, r1, 19695 | vldg v2, r2, v31, m3 | vsel v4, v13, v16, m3 | csum r25, r1, r3, r16
        bne.t r27, r5, l3
        sll r14, r18, r2 | vst v21, 28(r2), m0 | vcupd v13, v31, m6
        mxor m5, m5, m7
        sltiu r14, r6, 3 | vmax.16 v18, v11, v9, m2 | ccrc r23, r1, r4, ctx3
l3:
        slti r29, r11, -9650 | lw r11, 1468(r2)
        li r26, 0x5aa6
        li r27, 65
        li r28, 0xbf
        maxu r8, r22, r31 | lb r24, 2311(r1) | vbcst.32 v11, r8, m6 | vguard v9, r26, r27, r28, ctx2, 3
        slti r11, r11, 5638 | vfshi v24, v20, v19, 38, m7 | vcupd v1, v12, m0
        bne r31, r11, l4
        maxu r22, r13, r2 | vld v28, 2318(r1), m4 | vfshi v8, v29, v5, 46, m0
        srai r16, r21, 8 | vshuf.8 v2, v5, v21, m3 | vcupd v14, v31, m5
        nop
l4:
        bgeu.t r4, r27, l5
        sra r20, r29, r25 | vbcst.32 v23, r25, m5
l5:
        li r26, 0x8359
        li r27, 48
        li r28, 0x42
        lbu r6, 2493(r1) | vguard v11, r26, r27, r28, ctx0, 4
        li r26, 0x3d3e
        li r27, 389
        li r28, 0x195
        vldg v14, r1, v31, m1 | vadd.32 v21, v7, v22, m1 | vguard v18, r26, r27, r28, ctx3, 1
        sltiu r15, r31, 11398 | sb r27, 232(r2) | vandi.8 v0, v6, 2, m1
        loopi 3, l6
        srli r30, r2, 25 | csum r18, r1, r4, r11
        srli r18, r22, 26 | sw r22, 1968(r2)
l6: addi r31, r24, -12598 | vcomp.32 v5, v6, m3 | vcupd v3, v28, m7
        or r17, r0, r4 | vsts v6, r2, v31, m5 | vcmp.eq.8 m6, v13, v15, m0
        vld v20, 1914(r1), m2 | vcmp.le.16 m1, v1, v6, m3
        sltiu r30, r22, -4 | vxor.16 v24, v13, v7, m0 | ccrc r17, r1, r3, ctx3
        ori r8, r13, 8191 | mandn m2, m6, m5 | vcupd v26, v30, m6
        add r6, r11, r6 | lb r22, 166(r2)
        lbu r15, 1818(r1) | csum r10, r1, r4, r24
        sra r11, r27, r19 | vsts v14, r2, v31, m5 | vminu.16 v1, v29, v23, m5
        vandni.16 v10, v3, 23, m3 | ccrc r11, r1, r4, ctx1
        slti r9, r28, 32585 | lb r7, 152(r2) | vsel v15, v8, v26, m5
        li r26, 0x83e6
        li r27, 8
        li r28, 0x42
        sltiu r15, r11, -19456 | sh r16, 1140(r2) | vfsh v9, v20, v8, r31, m0 | vguard v14, r26, r27, r28, ctx3, 1
        slti r6, r20, 2312
        sll r14, r13, r2 | vsrl.8 v8, v26, v16, m6
        loopi 0, l7
        lh r6, 1766(r1) | vcupd v3, v11, m3
        min r10, r11, r29 | lb r18, 3110(r1) | vor.32 v8, v9, v3, m2
        nop
        vsts v4, r2, v31, m3 | ccrc r21, r1, r4, ctx3
l7: addi r31, r20, 12500 | vldg v28, r2, v31, m7 | vxor.32 v9, v29, v24, m3 | vcupd v11, v19, m2
        sltu r25, r3, r26 | lbu r6, 3252(r1) | vmini.32 v23, v17, 28, m7
        vld v20, 2877(r2), m5 | vcomp.8 v18, v19, m2 | csum r16, r1, r3, r18
        csum r25, r1, r4, r3
        li r26, 0x8099
        li r27, 362
        li r28, 0x17a
        max r21, r7, r27 | vst v23, 48(r2), m4 | vandn.8 v28, v23, v6, m7 | vguard v14, r26, r27, r28, ctx2, 7
        li r26, 0x3265
        li r27, 206
        li r28, 0xd6
        sh r23, 3020(r2) | vcomp.32 v13, v28, m1 | vguard v24, r26, r27, r28, ctx0, 2
        li r5, 9105
        exsetr r5
        vaddi.16 v5, v27, 31, m5 | ccrc r14, r1, r3, ctx3
        slli r15, r27, 5 | vshuf.16 v20, v4, v0, m5 | vcupd v6, v21, m6
        vfsh v3, v1, v15, r14, m1 | vcupd v25, v18, m5
        sltiu r12, r19, 14997 | sw r13, 3512(r2) | vbcst.8 v19, r6, m3 | ccrc r22, r1, r3, ctx1
        loopi 0, l8
        srl r30, r3, r15 | lh r15, 1078(r2) | vcupd v13, v14, m4
        addi r13, r30, 15042 | lhu r22, 2448(r2)
l8: add r23, r29, r31 | lhu r19, 1592(r1) | viota.8 v22, m2 | vcupd v9, v20, m1
        mgetl r17, m0
        li r26, 0x2c5
        li r27, 359
        li r28, 0x239
        slti r17, r27, -2 | vguard v24, r26, r27, r28, ctx3, 5
        vmin.32 v25, v29, v12, m6 | vcupd v30, v12, m2
        vfsh v20, v25, v17, r17, m1 | ccrc r14, r1, r3, ctx1
        vld v16, 2731(r1), m3
        mgetl r16, m5
        li r26, 0x8110
        li r27, 66
        li r28, 0x52
        and r15, r17, r24 | vguard v0, r26, r27, r28, ctx3, 8
        li r5, 49686
        exsetr r5
        bne r23, r16, l9
        addi r17, r12, -4267 | vst v31, 1752(r2), m4 | vcupd v10, v16, m2
l9:
        li r26, 0x84c0
        li r27, 512
        li r28, 0x200
        addi r30, r28, -32509 | vsub.16 v0, v2, v21, m5 | vguard v2, r26, r27, r28, ctx3, 2
        ori r20, r20, 59300
        bge.t r20, r7, l10
        add r9, r1, r25 | lw r20, 2620(r2) | vmaxui.8 v13, v27, 28, m1
        sw r14, 688(r2) | viota.16 v7, m1 | vcupd v26, v1, m0
        lhu r22, 196(r1)
l10:
        ori r10, r19, 5744 | vmax.8 v10, v25, v8, m2
        slti r17, r31, 0 | sh r1, 1406(r2) | vcupd v30, v16, m3
        sltiu r19, r30, -25102 | vsts v3, r2, v31, m6
        li r26, 0x49d9
        li r27, 4304
        li r28, 0x1107
        xori r17, r25, 51304 | vguard v14, r26, r27, r28, ctx2, 3
        sra r19, r6, r25 | vld v27, 1942(r1), m6 | ccrc r6, r1, r3, ctx0
        slt r9, r13, r18 | vldg v27, r1, v31, m2 | vcupd v20, v28, m0
        sh r7, 876(r2)
        vor.32 v5, v21, v19, m3 | vcupd v19, v15, m2
        xor r14, r22, r13 | vfshi v7, v29, v27, 50, m4
        min r12, r19, r22 | vshuf.32 v22, v15, v16, m1 | ccrc r16, r1, r3, ctx0
        vmaxu.16 v21, v18, v1, m7 | vcupd v10, v30, m0
        bge.t r17, r24, l11
        sw r0, 1496(r2) | ccrc r23, r1, r3, ctx0
        lui r16, 579 | vst v0, 4012(r2), m0 | vmax.16 v28, v22, v31, m0 | vcupd v5, v6, m1
        min r9, r17, r5 | vcmp.ltu.16 m6, v2, v7, m3
l11:
        srai r31, r0, 27 | vxor.32 v26, v30, v8, m4
        xor r18, r15, r20 | vshuf.16 v18, v23, v4, m2 | vcupd v25, v27, m3
        min r17, r28, r3 | vld v16, 2191(r2), m7 | vshuf.16 v19, v5, v4, m7 | csum r14, r1, r4, r0
        slti r13, r29, -7604 | vld v0, 1800(r2), m4 | vcmp.ltu.32 m5, v18, v11, m7 | csum r12, r1, r4, r4
        nop
        minu r31, r3, r0 | vld v20, 2337(r1), m4 | vmax.16 v22, v24, v9, m7
        slti r14, r26, -9125 | vst v26, 3047(r2), m0 | vfshi v15, v4, v27, 47, m0
        lw r13, 3964(r2) | vshuf.32 v24, v23, v22, m4
        or r11, r31, r16 | viota.16 v28, m4 | vcupd v13, v24, m1
        li r5, 49630
        exsetr r5
        xori r14, r19, 57086
        vst v12, 791(r2), m6 | vor.16 v13, v14, v23, m4 | vcupd v7, v1, m6
        vld v19, 2536(r2), m5 | vcupd v11, v30, m6
        vld v30, 794(r1), m5 | vcupd v3, v26, m6
        maxu r15, r22, r25 | mxor m1, m4, m3 | vcupd v20, v26, m0
        or r12, r14, r6 | vld v5, 1616(r1), m7
        slli r13, r6, 4 | sb r28, 749(r2) | csum r21, r1, r3, r9
        exset m7
        sub r13, r19, r22 | lb r25, 451(r2) | vor.32 v6, v11, v8, m5 | vcupd v1, v18, m1
        min r18, r10, r14 | vsts v17, r2, v31, m1 | vcupd v26, v1, m6
        bge.t r10, r5, l12
        maxu r11, r15, r20 | vldg v21, r2, v31, m7 | csum r17, r1, r3, r1
l12:
        nop
        lui r29, 50381 | vcupd v4, v20, m4
        sra r14, r5, r13 | vsts v24, r2, v31, m4 | vminui.32 v20, v15, 25, m3 | vcupd v18, v9, m2
        srai r6, r15, 29 | vst v25, 3042(r2), m7 | vmin.32 v25, v24, v19, m1 | vcupd v6, v5, m6
        lhu r13, 664(r2) | vcupd v18, v18, m1
        bgeu r2, r2, l13
        and r18, r27, r0 | sh r6, 1842(r2) | vcupd v23, v7, m5
        srli r29, r22, 23 | vld v17, 1349(r2), m0 | vcupd v2, v16, m0
l13:
        li r26, 0x804e
        li r27, 135
        li r28, 0x87
        lui r23, 32451 | vcmp.le.8 m6, v7, v15, m0 | vguard v2, r26, r27, r28, ctx2, 6
        and r21, r15, r24 | vst v10, 3653(r2), m5 | vand.16 v6, v11, v28, m1 | csum r10, r1, r4, r29
        maxu r12, r6, r4 | lbu r29, 700(r1) | vbcst.32 v7, r20, m5 | vcupd v4, v11, m6
        vcupd v23, v21, m4
        sltiu r9, r21, 4 | lh r20, 2836(r1) | vand.32 v6, v30, v7, m7
        bltu.t r17, r0, l14
        lbu r20, 1290(r1) | vsub.32 v13, v19, v20, m6 | ccrc r24, r1, r3, ctx0
l14:
        xor r16, r18, r13 | vst v1, 485(r2), m6 | ccrc r25, r1, r4, ctx0
        addi r7, r25, 16602 | vld v18, 643(r2), m5 | csum r12, r1, r3, r26
        li r26, 0x814
        li r27, 4871
        li r28, 0x130f
        sltu r24, r15, r28 | vld v1, 1895(r2), m5 | vguard v21, r26, r27, r28, ctx2, 7
        sll r19, r28, r20 | lh r23, 3120(r1) | vcmp.eq.8 m5, v18, v28, m7 | vcupd v14, v21, m2
        sltiu r8, r0, 23017 | vbcst.32 v24, r3, m7 | vcupd v6, v11, m3
        beq.t r12, r18, l15
        add r17, r20, r13 | vld v5, 2419(r2), m4 | vand.8 v6, v8, v7, m5 | vcupd v12, v12, m7
        srai r21, r19, 20 | sh r12, 2812(r2) | vandn.32 v18, v17, v12, m6 | vcupd v6, v5, m0
        xor r25, r28, r22 | sw r10, 1048(r2) | vext r22, v3, 10
l15:
        max r24, r29, r19 | lhu r16, 3182(r2) | ccrc r31, r1, r4, ctx1
        vldg v26, r2, v31, m7
        li r26, 0x62cb
        li r27, 31
        li r28, 0x2a
        addi r21, r27, 8187 | vsel v22, v17, v15, m1 | vguard v4, r26, r27, r28, ctx0, 5
        maxu r23, r28, r5 | sh r20, 1360(r2) | vshuf.32 v19, v23, v17, m3 | ccrc r22, r1, r3, ctx1
        sb r12, 1242(r2) | vcmp.le.32 m2, v25, v7, m0 | vcupd v22, v23, m3
        srai r24, r25, 26 | vst v24, 1942(r2), m3 | vsub.16 v23, v2, v3, m5
        vld v22, 3501(r2), m6 | vfshi v25, v11, v24, 50, m4 | vcupd v18, v1, m1
        xor r9, r23, r31 | lw r12, 4012(r1) | vshuf.8 v30, v18, v31, m0 | ccrc r19, r1, r4, ctx3
        vsub.8 v10, v16, v0, m6 | vcupd v20, v14, m6
        vst v2, 2513(r2), m5 | vsrli.8 v6, v4, 6, m5 | vcupd v4, v12, m0
        bltu r25, r4, l16
        sra r20, r1, r17 | vfsh v28, v20, v29, r23, m4 | vcupd v3, v25, m7
        add r23, r23, r8 | vmin.32 v16, v8, v30, m3 | vcupd v10, v18, m2
        srl r15, r31, r12 | sb r29, 1062(r2) | vcupd v21, v31, m3
l16:
        vmini.8 v13, v27, 11, m3 | vcupd v19, v4, m2
        sltiu r7, r2, 4 | sw r19, 3488(r2) | mor m7, m2, m2
        sub r20, r15, r24 | vst v17, 828(r2), m7 | vmaxui.16 v2, v15, 11, m7
        sltiu r11, r27, 2
        loopi 4, l17
        nop
l17: vsrl.32 v27, v24, v20, m3 | csum r31, r1, r4, r3
        vldg v7, r1, v31, m3 | csum r12, r1, r4, r19
        xori r18, r9, 40150 | vcupd v16, v14, m2
        vst v23, 3673(r2), m6 | vshuf.16 v23, v21, v10, m0 | vcupd v19, v24, m1
        bgeu r3, r4, l18
        lui r15, 38228 | sb r18, 3099(r2) | vminu.16 v22, v4, v21, m2 | vcupd v17, v2, m7
l18:
        addi r15, r6, 21369 | lhu r21, 484(r2) | ccrc r25, r1, r4, ctx1
        vxor.32 v18, v31, v6, m7 | vcupd v14, v9, m1
        min r31, r18, r16 | vbcst.32 v14, r27, m7
        max r24, r29, r5 | vst v29, 2602(r2), m3 | vcupd v6, v0, m2
        lh r13, 1536(r1) | ccrc r23, r1, r3, ctx0
        sltiu r8, r31, 26260 | vcupd v27, v2, m0
        lh r6, 2526(r1) | vcupd v11, v25, m1
        min r14, r17, r15 | vsll.16 v20, v28, v1, m6
        and r10, r26, r12 | vsts v17, r2, v31, m4 | vandn.8 v27, v0, v1, m1 | vcupd v9, v1, m3
        beq r14, r18, l19
        vori.32 v15, v7, 10, m3
        sltiu r16, r16, -4 | vcupd v8, v16, m7
        min r29, r28, r7 | vcmp.eq.32 m1, v8, v30, m3 | vcupd v23, v31, m0
l19:
        max r11, r26, r22 | lb r18, 2479(r2) | vsub.16 v21, v21, v31, m5
        vst v4, 1882(r2), m5 | vandn.16 v19, v17, v18, m4
        add r17, r14, r16 | vst v26, 3643(r2), m0 | vcupd v14, v16, m4
        xor r10, r23, r1 | vst v11, 4018(r2), m3 | vcupd v2, v5, m5
        max r7, r20, r17 | vsts v28, r2, v31, m1 | vbcst.16 v17, r30, m2 | vcupd v13, v9, m6
        slti r31, r17, -15023 | vsts v26, r2, v31, m7 | vor.16 v23, v23, v17, m3
        vld v11, 4019(r2), m0
        li r26, 0x2534
        li r27, 428
        li r28, 0x1b4
        slti r14, r0, -1 | vminu.32 v19, v4, v25, m6 | vguard v10, r26, r27, r28, ctx1, 6
        li r26, 0x537c
        li r27, 564
        li r28, 0x234
        add r11, r27, r15 | lbu r22, 1674(r2) | vcmp.ne.32 m7, v25, v15, m2 | vguard v10, r26, r27, r28, ctx0, 3
; guard that faults (wrap), resumed behind it
        li r26, 0x40
        li r27, 133
        li r28, 0x49249249
        andi r13, r22, 81 | vldg v2, r1, v31, m7 | vext r17, v7, 15 | vguard v5, r26, r27, r28, ctx0, 8
guard_resume:
        ori r9, r20, 14486 | lh r15, 2836(r1) | vshuf.8 v20, v30, v15, m1 | vcupd v13, v23, m0
        vbcst.16 v17, r26, m2 | vcupd v24, v20, m4
        slli r30, r22, 27 | vsts v6, r2, v31, m1
        ori r8, r27, 53719 | sh r2, 2234(r2) | vslli.16 v10, v1, 11, m1
        sll r11, r21, r27 | vld v9, 2728(r2), m0 | vcomp.16 v13, v18, m3 | csum r15, r1, r3, r7
        maxu r19, r7, r29 | vsll.16 v3, v19, v22, m6 | vcupd v2, v12, m6
        lb r10, 1358(r1)
        loopi 1, l20
        sll r24, r21, r7 | vcupd v24, v31, m1
        sra r23, r4, r8 | vld v3, 94(r2), m6 | vxor.16 v22, v17, v26, m1 | vcupd v0, v19, m5
l20: addi r10, r19, 16469 | vld v3, 39(r2), m7 | vandn.16 v23, v25, v26, m6 | ccrc r18, r1, r4, ctx3
        addi r12, r9, -20924 | vst v0, 2064(r2), m4 | vxor.8 v9, v27, v17, m5
        maxu r9, r14, r20 | vsub.16 v3, v12, v24, m4
        xori r18, r25, 31428 | ccrc r17, r1, r3, ctx3
        li r26, 0x3967
        li r27, 7
        li r28, 0xf
        slti r29, r20, 5280 | vfshi v1, v19, v19, 50, m0 | vguard v18, r26, r27, r28, ctx1, 5
        xori r29, r26, 52258 | vmini.8 v28, v19, 21, m1
        add r13, r14, r18 | sh r23, 818(r2)
        vmin.16 v29, v14, v22, m0
        vfshi v24, v12, v6, 33, m0
        li r26, 0x1656
        li r27, 332
        li r28, 0x15c
        addi r15, r13, 29149 | vst v25, 944(r2), m1 | vguard v28, r26, r27, r28, ctx2, 3
        li r26, 0x3130
        li r27, 200
        li r28, 0xd4
        addi r29, r21, -31405 | lhu r24, 3602(r2) | vsel v27, v30, v19, m5 | vguard v12, r26, r27, r28, ctx2, 3
        xor r10, r29, r29 | sb r17, 1217(r2) | ccrc r16, r1, r3, ctx3
        nop
        vld v2, 1222(r2), m2 | vcupd v22, v15, m6
        sltu r14, r14, r21 | vldg v1, r1, v31, m1 | vcupd v11, v20, m7
        vst v7, 1317(r2), m5 | vsrl.16 v26, v26, v15, m0 | vcupd v2, v25, m2
        max r22, r1, r15 | sb r4, 2658(r2) | vshuf.16 v10, v21, v19, m3 | vcupd v23, v27, m2
        srli r29, r14, 1 | vadd.16 v14, v14, v22, m1
        slli r13, r23, 8 | vld v16, 2984(r2), m0
        vst v8, 1738(r2), m7 | viota.8 v27, m0 | vcupd v19, v19, m4
        vld v19, 273(r1), m2 | vandi.8 v13, v23, 8, m6
        li r5, 0xFFFF
        exsetr r5
        vsts v0, r2, v31, m0 | vshuf.8 v22, v24, v5, m6 | vcupd v16, v11, m6
        addi r9, r21, -31427 | sw r3, 2528(r2) | vsrl.8 v30, v8, v30, m7
        li r26, 0x8082
        li r27, 512
        li r28, 0x210
        vguard v11, r26, r27, r28, ctx2, 7
        ori r15, r18, 11704 | vldg v26, r2, v31, m6 | vcupd v24, v8, m6
        vst v7, 1903(r2), m5 | vcupd v4, v25, m7
        lbu r20, 937(r2) | mgetl r18, m4 | vcupd v20, v8, m6
        bge r3, r14, l21
        xor r22, r6, r21 | sw r9, 932(r2) | vcupd v7, v21, m3
        lui r31, 33509 | lb r12, 2170(r1)
        srl r31, r16, r10 | lhu r18, 48(r2) | ccrc r20, r1, r4, ctx3
l21:
        lh r23, 1662(r2) | vcomp.8 v10, v19, m7
        bgeu r2, r15, l22
        min r6, r11, r31 | vsel v6, v30, v22, m6 | vcupd v22, v29, m0
        lh r24, 3264(r2) | viota.8 v5, m6 | vcupd v30, v10, m5
        srai r16, r10, 12 | sh r11, 328(r2) | vor.32 v13, v8, v20, m4
l22:
        lw r23, 1352(r2)
        loopi 3, l23
        vldg v1, r1, v31, m1
        sw r30, 528(r2) | vminu.32 v16, v21, v9, m3
        vext r30, v24, 7 | vcupd v14, v10, m7
        slti r31, r8, 4
l23: xor r23, r12, r25 | sh r10, 2440(r2) | vcomp.16 v25, v22, m5 | vcupd v20, v12, m3
        beq.t r30, r23, l24
        vsub.16 v21, v2, v20, m3
l24:
        slt r9, r25, r2 | vld v4, 3559(r1), m1
        lui r22, 30571 | vst v14, 3669(r2), m3 | vcmp.eq.32 m5, v7, v19, m0 | vcupd v30, v31, m0
        vcmp.leu.8 m2, v16, v7, m7
        li r26, 0x7f67
        li r27, 506
        li r28, 0x214
        slli r11, r10, 27 | vfsh v21, v14, v6, r6, m6 | vguard v28, r26, r27, r28, ctx2, 7
        add r7, r22, r6 | vst v11, 1514(r2), m6 | vcupd v2, v6, m1
        slti r23, r11, -12221 | vld v20, 595(r1), m1 | vxor.16 v6, v8, v8, m0 | vcupd v21, v1, m3
        li r5, 0xFFFF
        exsetr r5
        addi r22, r17, 27275 | lhu r31, 2706(r2) | viota.8 v28, m3 | vcupd v21, v31, m5
        bne r7, r1, l25
        vld v2, 848(r1), m2 | vbcst.16 v29, r15, m7
        or r9, r16, r4 | sw r18, 1436(r2)
l25:
        max r21, r16, r30 | sh r23, 3790(r2) | vmax.8 v9, v28, v19, m4
        addi r16, r27, -1064
        sub r15, r27, r12 | viota.8 v25, m5
        lh r23, 3034(r2) | vcupd v8, v10, m5
        sll r23, r10, r0
        bne.t r4, r0, l26
        sltiu r16, r30, -26265 | sh r24, 2638(r2) | mgetl r11, m2
l26:
        vst v10, 1244(r2), m0 | vmax.8 v16, v2, v30, m4
        slli r9, r6, 27 | sw r27, 712(r2) | mor m4, m4, m6 | ccrc r24, r1, r3, ctx3
        vst v0, 3370(r2), m6
        vld v20, 2790(r1), m2 | vcupd v9, v16, m7
        sltu r30, r3, r28 | vshuf.32 v2, v16, v31, m6 | vcupd v11, v3, m1
        sll r14, r23, r4 | vld v23, 1963(r1), m7 | viota.32 v25, m3 | vcupd v17, v11, m5
        maxu r12, r24, r5 | vcupd v2, v3, m6
        and r8, r17, r22 | lb r31, 2316(r2) | vcmp.ne.16 m6, v15, v29, m4 | vcupd v2, v27, m0
        vcupd v16, v20, m0
        vmin.8 v7, v6, v1, m6 | vcupd v14, v11, m3
        lbu r10, 2087(r1) | vcmp.lt.8 m1, v29, v10, m0 | vcupd v20, v18, m3
        vmaxu.32 v23, v0, v18, m2 | vcupd v29, v8, m6
        addi r6, r28, 19088
        vcupd v21, v26, m7
        addi r14, r11, -5674 | vfshi v1, v14, v16, 38, m0
        addi r11, r7, -20122 | viota.8 v23, m0 | vcupd v15, v2, m4
        slti r31, r25, -1 | vbcst.16 v10, r12, m6
        loopi 3, l27
        lhu r17, 3260(r1) | vbcst.32 v13, r3, m1 | vcupd v8, v0, m7
        and r15, r30, r15 | vsts v23, r2, v31, m0 | viota.32 v18, m0 | csum r24, r1, r3, r14
l27: srli r25, r17, 31 | lbu r24, 3085(r2) | ccrc r10, r1, r4, ctx0
        or r30, r0, r3 | vst v8, 566(r2), m5 | vmin.8 v11, v25, v7, m7
        sra r25, r22, r11 | vst v9, 1116(r2), m1 | vfshi v19, v28, v21, 15, m1
        maxu r15, r28, r0 | vsrl.32 v25, v19, v22, m3
        li r26, 0xfd6
        li r27, 512
        li r28, 0x200
        lui r20, 3819 | lb r11, 1943(r1) | vguard v18, r26, r27, r28, ctx1, 1
        lui r8, 42296 | vld v17, 1012(r2), m6 | vcupd v26, v1, m6
        addi r14, r31, -31477 | vld v21, 663(r2), m6
        bge r29, r3, l28
        vsel v25, v14, v12, m2 | vcupd v19, v9, m3
        xor r8, r24, r22
l28:
        slti r6, r7, -12112 | vminui.16 v25, v22, 2, m7
        loopi 1, l29
l29: maxu r14, r22, r26 | vld v26, 3238(r2), m6 | vcupd v9, v12, m2
        sra r21, r17, r17 | vori.8 v3, v15, 10, m7
        max r10, r31, r9 | vcupd v12, v0, m7
        lhu r14, 2844(r2) | mor m6, m1, m0 | vcupd v27, v1, m6
        lui r30, 8298 | lbu r17, 2702(r1)
        lui r17, 25266 | vst v26, 369(r2), m2 | vcupd v18, v14, m1
        srli r20, r19, 17 | vldg v13, r1, v31, m4
        srai r13, r17, 6 | vsll.16 v8, v28, v20, m5 | vcupd v23, v21, m2
        sltiu r11, r9, -1 | viota.16 v25, m3
        sh r3, 1972(r2) | vcupd v2, v21, m2
        bltu.t r3, r2, l30
        xor r10, r6, r3 | vcmp.ne.16 m1, v26, v3, m5
l30:
        vldg v7, r2, v31, m3 | vadd.16 v29, v17, v16, m7
        vmaxi.16 v19, v6, 19, m5
        bne r1, r21, l31
        lhu r18, 3250(r1) | csum r8, r1, r4, r25
l31:
        or r24, r8, r31 | vsub.8 v7, v29, v27, m5 | vcupd v28, v10, m7
        vst v3, 3338(r2), m4 | vmaxu.32 v14, v21, v3, m3
        slli r19, r19, 4 | vld v17, 3154(r2), m4 | vmaxu.16 v30, v25, v4, m5 | vcupd v1, v11, m5
        vsts v4, r2, v31, m4 | vmini.16 v30, v14, 8, m1
        sw r18, 540(r2) | vshuf.16 v22, v23, v3, m4 | vcupd v13, v26, m6
        li r26, 0x5431
        li r27, 512
        li r28, 0x210
        add r23, r21, r14 | vst v13, 3514(r2), m3 | vcmp.ne.16 m1, v13, v12, m4 | vguard v24, r26, r27, r28, ctx0, 3
        vcupd v4, v6, m3
        slli r12, r23, 1 | lbu r11, 1962(r2)
        or r22, r30, r27 | lh r23, 1160(r1) | vcmp.le.8 m2, v11, v31, m0 | vcupd v23, v10, m5
        vsts v4, r2, v31, m0 | vsub.8 v18, v0, v0, m6
        sh r22, 2354(r2) | vfsh v5, v27, v15, r21, m7 | vcupd v15, v26, m7
        sltiu r23, r31, 30789 | vst v26, 1360(r2), m1 | vslli.16 v14, v0, 19, m5
        srli r17, r2, 3 | lbu r20, 877(r1) | vcupd v7, v3, m7
        vcmp.ne.16 m3, v27, v25, m5 | ccrc r24, r1, r4, ctx0
        dbset r16
        ori r20, r23, 9138 | vld v24, 4013(r2), m4 | vmin.16 v23, v14, v4, m0 | vcupd v25, v23, m5
        bge.t r24, r8, l32
        lw r10, 2552(r2)
l32:
        sw r9, 412(r2) | vor.16 v8, v19, v10, m7 | vcupd v6, v27, m6
        lb r31, 4067(r2) | vand.16 v17, v4, v16, m5
        sltiu r7, r24, 5 | lh r20, 2194(r2) | vcupd v27, v7, m6
        vld v14, 2758(r2), m4 | vminui.32 v20, v15, 27, m2
        sw r1, 1468(r2) | vandn.8 v28, v28, v5, m2
        li r5, 33713
        exsetr r5
        sll r29, r25, r9 | lb r14, 1077(r1) | vcupd v11, v7, m2
        lhu r21, 3940(r2) | vori.8 v0, v29, 23, m7 | csum r8, r1, r4, r0
        vld v28, 688(r1), m7 | vsrl.16 v21, v29, v2, m3 | vcupd v29, v0, m6
        vsts v19, r2, v31, m4 | mgetl r6, m5 | vcupd v2, v8, m7
        or r30, r19, r6 | lb r15, 938(r2)
        minu r10, r21, r0 | ccrc r18, r1, r3, ctx3
        vst v15, 323(r2), m4 | vsub.16 v12, v7, v26, m5 | vcupd v14, v0, m7
        sb r17, 2461(r2) | viota.16 v9, m3 | vcupd v26, v27, m1
        slt r7, r11, r22 | vbcst.8 v4, r21, m1 | vcupd v17, v2, m6
        li r26, 0x868d
        li r27, 40
        li r28, 0x28
        vguard v20, r26, r27, r28, ctx3, 8
        addi r10, r8, -5764 | lbu r18, 2033(r1) | vcmp.ne.32 m5, v13, v6, m3
        vld v2, 1350(r2), m1 | vbcst.8 v13, r11, m0 | vcupd v15, v31, m3
        bltu.t r2, r9, l33
        or r20, r2, r17 | vsts v20, r2, v31, m2 | vcupd v15, v2, m4
l33:
        vsts v25, r2, v31, m7 | vcupd v30, v28, m6
        slti r16, r14, 5 | vmaxi.16 v26, v12, 6, m0 | vcupd v19, v13, m6
        andi r21, r2, 28678 | vxor.16 v8, v20, v25, m1 | csum r16, r1, r3, r19
        srai r20, r1, 4 | sw r15, 3216(r2)
        blt r23, r30, l34
        and r13, r5, r6 | vmaxu.16 v30, v6, v15, m5 | vcupd v22, v20, m6
l34:
        sw r26, 4048(r2) | vcmp.ltu.16 m6, v31, v9, m3
        minu r21, r17, r19 | vld v18, 2332(r2), m1 | vfshi v9, v11, v20, 53, m4
        bgeu r18, r10, l35
        srli r12, r2, 8 | vcupd v18, v8, m1
l35:
        slti r31, r21, -2 | lw r9, 2652(r2)
        li r26, 0x8028
        li r27, 4005
        li r28, 0xfa5
        sub r22, r3, r28 | lw r16, 416(r1) | vcomp.8 v3, v3, m4 | vguard v4, r26, r27, r28, ctx2, 1
        addi r21, r4, -307 | lw r25, 2656(r1)
        sltiu r13, r30, 0 | vshuf.32 v1, v22, v26, m0 | vcupd v16, v17, m4
        sltiu r9, r21, -2 | vld v15, 3239(r1), m2 | vcupd v25, v26, m7
        loopi 2, l36
l36: srli r13, r5, 16 | vst v19, 3770(r2), m1 | vsubi.32 v1, v26, 26, m4 | vcupd v26, v0, m7
        srai r7, r3, 18
        slti r7, r20, -1 | vld v22, 824(r1), m6 | vmin.32 v7, v4, v4, m6 | vcupd v18, v13, m7
        lw r14, 308(r1) | vsll.32 v16, v12, v2, m1 | vcupd v22, v19, m7
        bne.t r2, r5, l37
        vori.16 v4, v22, 13, m7
        viota.16 v21, m7 | vcupd v10, v18, m0
        slti r24, r4, 0 | sh r0, 4022(r2) | vmin.32 v21, v18, v28, m4 | csum r21, r1, r4, r22
l37:
        halt
        .org 3968
        jmp guard_resume
