; Random program, seed 1, written by gen_random.py --guard
;! data 0x0 8192 random
;! data 0x2000 0x6000 random
;! data 0x8000 4096 zero
;! check 0x8000 4096
;! expect fault COMMAND 3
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
        vcmp.eq.16 m1, v1, v9
        vcmp.eq.16 m2, v2, v10
        vcmp.le.16 m3, v3, v11
        vcmp.leu.16 m4, v4, v12
        vcmp.ne.8 m5, v5, v13
        vcmp.le.8 m6, v6, v14
        vcmp.le.16 m7, v7, v15
        vandi.32 v31, v30, 31
        vslli.32 v31, v31, 7
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        crcctx ctx1, 16, 0x1021, 0xFFFF, 0, 0, r20, r21
        crcctx ctx2, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        crcctx ctx3, 16, 0x8BB7, 0, 0, 0, r20, r21
        li r3, 2
        li r4, 456
        addi r9, r20, -29433 | lbu r18, 2973(r2)
        xor r13, r14, r29 | sw r6, 3776(r2) | vcupd v7, v21, m6
        sltu r15, r31, r25 | sw r25, 3264(r2) | vsra.8 v23, v5, v28, m1 | vcupd v1, v30, m0
        addi r24, r25, -3023 | vst v14, 1656(r2), m5 | vsrai.32 v29, v17, 8, m6 | vcupd v27, v3, m7
        maxu r22, r26, r31 | sw r21, 2212(r2) | mxor m7, m0, m1
        li r26, 0x89ff
        li r27, 512
        li r28, 0x208
        vguard v10, r26, r27, r28, ctx1, 1
        sra r31, r20, r31
        viota.16 v27, m0
        vld v14, 914(r2), m0 | vori.8 v20, v27, 3, m4
        vst v26, 2313(r2), m4 | vcupd v13, v29, m2
        andi r25, r2, 45472 | vfshi v12, v31, v6, 63, m6
        minu r11, r12, r20 | vst v21, 1758(r2), m3
        slli r30, r31, 2 | csum r16, r1, r4, r23
        vcupd v9, v8, m5
        bge r4, r14, l1
        vxori.8 v7, v29, 0, m1 | ccrc r19, r1, r3, ctx0
        sb r10, 1846(r2) | mgetl r14, m4
        vcupd v20, v28, m6
l1:
        vsts v29, r2, v31, m1 | vcupd v30, v22, m4
        loopi 1, l2
        vst v5, 4027(r2), m7 | vcupd v14, v24, m4
        vmini.32 v19, v15, 5, m1
l2: ccrc r8, r1, r3, ctx1
        addi r10, r6, -10061
        vst v18, 517(r2), m3
        slti r31, r13, -12073 | vsrl.32 v4, v28, v27, m4 | vcupd v25, v21, m2
        sw r3, 76(r2) | vmini.16 v8, v8, 25, m4
        li r26, 0x39c9
        li r27, 68
        li r28, 0x144
        vsts v26, r2, v31, m5 | vfshi v17, v14, v3, 47, m1 | vguard v10, r26, r27, r28, ctx1, 8
        and r15, r19, r23 | vst v5, 3507(r2), m1 | viota.16 v24, m4
        srl r30, r25, r22 | lw r7, 3308(r1)
        vsts v5, r2, v31, m7 | vsrl.16 v24, v27, v25, m2
        min r25, r26, r7 | csum r12, r1, r3, r1
        andi r12, r11, 26273 | vsub.16 v28, v10, v22, m7 | vcupd v24, v13, m4
        min r24, r0, r18 | vsts v8, r2, v31, m1 | vsubi.8 v19, v27, 28, m5 | vcupd v25, v21, m7
        bge r13, r0, l3
        sltiu r22, r12, 1 | vst v19, 2879(r2), m2 | vsel v12, v23, v0, m6 | vcupd v4, v31, m3
        sltiu r29, r1, 5 | sh r11, 3466(r2) | vcomp.32 v0, v22, m6 | csum r14, r1, r4, r2
l3:
        lhu r8, 672(r1) | vfsh v5, v25, v17, r13, m4
        vldg v23, r2, v31, m0 | vcupd v17, v22, m3
        slti r14, r21, -2 | lhu r25, 3800(r2) | vshuf.32 v17, v12, v4, m2 | vcupd v9, v16, m7
        vmax.32 v25, v15, v7, m3
        bge.t r6, r11, l4
        vldg v13, r1, v31, m7 | vcomp.32 v28, v21, m1 | ccrc r18, r1, r4, ctx1
l4:
        or r15, r29, r24 | lw r21, 3724(r1)
        li r26, 0x8322
        li r27, 512
        li r28, 0x228
        vld v1, 1586(r1), m2 | vmaxi.16 v24, v16, 19, m1 | vguard v0, r26, r27, r28, ctx3, 1
        li r26, 0x30ab
        li r27, 196
        li r28, 0xc4
        srl r14, r12, r28 | vguard v16, r26, r27, r28, ctx0, 1
        vslli.32 v22, v27, 12, m5 | vcupd v4, v17, m1
        dbset r6
        bge r2, r3, l5
        sh r20, 406(r2) | vcupd v8, v25, m7
        lb r16, 140(r2) | vcmp.leu.16 m7, v20, v8, m4
        sll r23, r13, r21 | sw r6, 1968(r2) | vcupd v1, v18, m2
l5:
        loopi 3, l6
        lb r8, 3338(r2) | vandni.16 v26, v19, 0, m5 | csum r16, r1, r3, r28
        sltiu r17, r24, -3 | vcomp.32 v16, v15, m5 | vcupd v21, v10, m0
        vld v7, 3138(r1), m6 | vsubi.16 v6, v17, 5, m3 | vcupd v13, v11, m6
        vst v18, 900(r2), m3 | vfshi v15, v27, v28, 24, m5 | vcupd v16, v26, m3
l6: sh r25, 312(r2) | vori.8 v27, v2, 19, m7 | vcupd v7, v19, m5
        sltiu r23, r18, 3 | vld v19, 1236(r2), m2 | vmaxi.32 v10, v16, 2, m6 | vcupd v1, v5, m1
        slti r17, r30, -17497 | lb r10, 3334(r1) | vcupd v18, v26, m4
        lhu r16, 2930(r1) | vfsh v25, v27, v5, r13, m1 | ccrc r6, r1, r3, ctx1
        lb r6, 2506(r2) | vcmp.leu.32 m1, v27, v22, m0 | vcupd v7, v16, m4
        loopi 0, l7
        xor r18, r7, r28 | sh r30, 474(r2) | vcupd v12, v10, m4
l7: srai r23, r18, 13 | vcupd v22, v17, m0
        ori r9, r14, 32289 | lhu r12, 2182(r1) | vxori.32 v26, v17, 17, m7 | vcupd v30, v15, m5
        loopi 1, l8
        sltiu r7, r20, -2 | vmax.8 v8, v8, v16, m3 | vcupd v11, v7, m3
        slti r30, r19, -30140 | vst v14, 346(r2), m3 | vcupd v17, v24, m0
        ccrc r24, r1, r3, ctx0
        slt r16, r15, r17
l8: srai r29, r15, 21 | vsub.16 v7, v22, v8, m4 | vcupd v30, v26, m6
        ccrc r13, r1, r4, ctx1
        vsra.32 v25, v6, v23, m1 | vcupd v1, v19, m7
        lhu r12, 1494(r2) | vext r10, v28, 0 | ccrc r29, r1, r3, ctx1
        li r26, 0x7644
        li r27, 496
        li r28, 0x200
        vld v0, 3406(r1), m1 | vori.32 v22, v17, 15, m7 | vguard v6, r26, r27, r28, ctx0, 7
        max r7, r20, r27 | viota.16 v3, m6
        slti r29, r9, 3 | vsll.8 v21, v7, v1, m7 | vcupd v25, v14, m1
        dbset r21
        sltiu r21, r23, -2 | sb r31, 2340(r2) | vcomp.8 v9, v0, m6 | vcupd v11, v29, m6
        xor r10, r9, r6 | vsel v14, v25, v0, m3 | vcupd v21, v15, m1
        lui r11, 28424 | vst v12, 2868(r2), m1 | ccrc r29, r1, r3, ctx3
        li r26, 0x4fdf
        li r27, 67
        li r28, 0x43
        vld v20, 2054(r2), m6 | vbcst.16 v24, r9, m4 | vguard v16, r26, r27, r28, ctx3, 8
        ori r25, r5, 18705 | vcupd v0, v9, m2
        vminui.16 v27, v15, 12, m7
        lhu r18, 2794(r2) | vcupd v4, v15, m6
        bgeu.t r25, r22, l9
        sra r31, r9, r22 | lbu r15, 89(r2) | vcupd v23, v28, m4
        min r16, r10, r8 | lw r19, 3048(r1) | ccrc r31, r1, r4, ctx3
        max r31, r16, r0 | vcupd v30, v14, m4
l9:
        li r26, 0x6bd3
        li r27, 578
        li r28, 0x24a
        mgetl r18, m7 | vguard v21, r26, r27, r28, ctx3, 3
        lhu r19, 3918(r1) | vcupd v24, v23, m3
        li r5, 0xFFFF
        exsetr r5
        ori r8, r21, 5793 | lh r10, 176(r2) | mandn m3, m0, m7
        xori r25, r17, 47314 | vsts v1, r2, v31, m1 | ccrc r16, r1, r4, ctx3
        li r26, 0x822d
        li r27, 560
        li r28, 0x240
        srai r17, r13, 9 | sw r23, 1720(r2) | vcomp.16 v23, v2, m3 | vguard v25, r26, r27, r28, ctx0, 6
        slti r8, r10, 4250 | vld v15, 404(r1), m4 | mor m3, m0, m7 | vcupd v2, v1, m5
        vst v27, 755(r2), m3 | vcupd v7, v17, m7
        loopi 0, l10
        min r25, r22, r14 | mand m5, m3, m3 | ccrc r22, r1, r4, ctx3
        lh r25, 2512(r2) | vcmp.ne.16 m1, v6, v27, m5 | vcupd v30, v28, m7
l10: vmin.8 v25, v16, v16, m4 | vcupd v29, v22, m3
        sw r24, 592(r2) | vcmp.le.32 m6, v22, v0, m4
        ori r7, r13, 15713 | vst v4, 525(r2), m4 | vxori.16 v14, v1, 24, m5 | vcupd v29, v4, m3
        nop
        sltiu r15, r23, -1 | lb r10, 1789(r2) | vcupd v19, v5, m7
        bltu.t r16, r27, l11
        xor r25, r10, r8 | vsts v4, r2, v31, m3
        slli r8, r3, 21
l11:
        li r5, 13115
        exsetr r5
        slti r13, r11, -2 | vst v2, 1357(r2), m5 | vcmp.eq.8 m2, v5, v11, m3
        add r20, r9, r14 | vsts v3, r2, v31, m1 | vshuf.8 v11, v7, v3, m3
        srli r7, r16, 22 | vst v24, 3541(r2), m6
        slti r9, r15, 3 | vandn.16 v23, v26, v29, m5 | vcupd v1, v23, m2
        vbcst.8 v10, r5, m2 | vcupd v22, v20, m2
        sub r10, r22, r28 | vld v4, 1964(r1), m0 | vbcst.32 v12, r23, m5
        beq r17, r13, l12
        sh r23, 1000(r2) | vor.8 v18, v0, v12, m1 | vcupd v9, v10, m3
l12:
        li r26, 0x5b0a
        li r27, 512
        li r28, 0x238
        and r12, r14, r9 | lh r21, 200(r1) | vcmp.lt.32 m6, v13, v5, m7 | vguard v10, r26, r27, r28, ctx1, 7
        slti r6, r13, -5 | sh r31, 554(r2)
        lui r25, 63035 | vandn.8 v20, v1, v11, m5
        lui r19, 21280 | vxori.32 v17, v22, 11, m4
        slti r24, r12, 30295 | lbu r29, 3035(r1) | vcupd v30, v20, m2
        sltu r23, r28, r10 | lh r17, 972(r2) | vsel v19, v5, v28, m5
        lui r24, 64279 | vld v3, 2680(r2), m2 | viota.8 v29, m4 | vcupd v11, v19, m3
        sltiu r23, r19, -1 | vst v18, 2758(r2), m2 | vcomp.32 v21, v7, m6 | vcupd v28, v28, m7
        ccrc r18, r1, r4, ctx3
        vxor.32 v24, v18, v22, m2
        ori r8, r14, 57881 | vsra.16 v29, v17, v26, m7
        srli r25, r30, 9
        srai r29, r9, 6 | sh r20, 2294(r2) | vminu.32 v24, v31, v28, m4
        lbu r21, 628(r2) | vmini.32 v20, v20, 20, m5
        sltiu r12, r10, -613
        slti r30, r26, 0 | vld v11, 1592(r1), m5 | vshuf.16 v14, v14, v4, m5
        vcomp.8 v9, v7, m5 | vcupd v17, v13, m3
        bne r9, r7, l13
        sltu r10, r21, r20 | vsub.32 v15, v31, v31, m0
        lui r12, 36706 | sb r30, 1571(r2) | ccrc r13, r1, r3, ctx3
l13:
        lb r9, 1359(r2) | vcupd v30, v17, m2
        srli r18, r26, 13
        exset m6
        addi r7, r11, 23617 | lbu r10, 3710(r2) | vadd.32 v3, v29, v8, m5
        sb r1, 3298(r2) | vext r24, v30, 15 | vcupd v8, v25, m6
        exset m6
        sub r8, r13, r23 | csum r29, r1, r3, r27
        vmini.16 v19, v25, 30, m0 | vcupd v20, v30, m7
        vsra.32 v11, v20, v25, m6 | vcupd v14, v19, m0
        li r26, 0x8a8c
        li r27, 182
        li r28, 0xbe
        lb r20, 1923(r2) | vfshi v23, v8, v0, 8, m3 | vguard v29, r26, r27, r28, ctx2, 3
        addi r22, r1, -19939 | vld v28, 2502(r1), m7 | vsubi.32 v2, v12, 2, m0
        maxu r23, r9, r14 | vfshi v27, v17, v8, 31, m4
        sh r30, 3454(r2) | vcomp.32 v4, v11, m0 | vcupd v26, v22, m5
        nop
        viota.16 v24, m0
        lui r12, 4588 | sw r1, 3540(r2) | vcupd v18, v27, m3
        vmax.8 v22, v27, v25, m6 | vcupd v27, v8, m0
        sltiu r12, r17, -18797 | vxori.16 v16, v1, 6, m5
        lui r6, 51296 | vst v14, 2086(r2), m0 | vcmp.lt.8 m3, v15, v2, m7 | csum r7, r1, r4, r19
        li r26, 0x8269
        li r27, 398
        li r28, 0x1a3
        slti r31, r13, 0 | vld v30, 3577(r2), m3 | vguard v15, r26, r27, r28, ctx1, 8
        lw r23, 1292(r1) | vbcst.16 v10, r7, m3 | vcupd v14, v18, m7
        lw r20, 40(r2) | vxor.8 v27, v7, v12, m0
        add r17, r17, r18 | vcupd v2, v13, m1
        add r30, r7, r12 | vsel v1, v28, v1, m3
        sll r8, r1, r8 | lh r23, 1630(r1)
        slli r22, r29, 11 | vld v8, 2154(r1), m0 | vcomp.8 v9, v14, m6 | vcupd v30, v4, m0
        bge.t r17, r2, l14
        vsts v1, r2, v31, m4 | vcupd v10, v14, m1
l14:
        li r5, 10794
        exsetr r5
        li r26, 0xa2c
        li r27, 512
        li r28, 0x200
        maxu r12, r29, r6 | vldg v4, r1, v31, m5 | vsll.16 v23, v27, v15, m7 | vguard v22, r26, r27, r28, ctx3, 7
        min r25, r6, r11 | vld v22, 105(r1), m6 | vsra.16 v29, v7, v14, m7
        vld v21, 2342(r1), m2 | vsra.8 v28, v15, v31, m6
        vsel v14, v18, v5, m2 | vcupd v28, v30, m1
        srli r7, r3, 2 | vcupd v21, v1, m7
        sw r1, 236(r2) | vadd.16 v9, v11, v14, m1
        li r26, 0x7019
        li r27, 55
        li r28, 0xba
        slti r31, r24, -1 | vld v1, 1935(r1), m6 | vguard v27, r26, r27, r28, ctx1, 3
        bltu r11, r17, l15
        slt r17, r29, r25 | lw r23, 1084(r1) | vcupd v24, v10, m4
        andi r14, r31, 63376 | csum r9, r1, r4, r1
l15:
        li r26, 0x8518
        li r27, 276
        li r28, 0x114
        slt r8, r14, r28 | vbcst.8 v27, r21, m2 | vguard v22, r26, r27, r28, ctx3, 1
        vsts v11, r2, v31, m2 | vfshi v7, v13, v30, 20, m3 | vcupd v8, v25, m6
        or r8, r1, r23 | vsub.16 v17, v27, v21, m7
        and r6, r4, r1 | vsll.32 v17, v16, v24, m1 | ccrc r16, r1, r3, ctx3
        sll r30, r1, r28 | vst v20, 3766(r2), m6 | vshuf.16 v3, v28, v6, m6 | vcupd v1, v0, m6
        lw r15, 3372(r2) | vshuf.16 v30, v18, v16, m0 | vcupd v9, v20, m2
        srai r23, r8, 25 | vcmp.eq.16 m1, v10, v17, m6 | vcupd v6, v29, m2
        max r8, r6, r6 | vcmp.le.8 m7, v9, v22, m1 | vcupd v14, v10, m7
        sll r25, r25, r10 | lb r29, 3310(r1) | vcmp.ltu.32 m3, v0, v3, m4 | vcupd v29, v24, m1
        sll r30, r8, r1 | sh r9, 3324(r2) | vcupd v13, v21, m2
        min r31, r30, r22 | vxor.32 v28, v7, v16, m0 | vcupd v13, v14, m3
        vori.8 v27, v30, 6, m4 | csum r30, r1, r3, r10
        li r5, 23967
        exsetr r5
        vld v9, 906(r1), m4 | vfshi v1, v21, v1, 25, m2
        vld v23, 432(r1), m0 | vmaxu.16 v21, v26, v21, m4 | vcupd v4, v27, m3
        xori r31, r1, 7048 | vshuf.32 v28, v18, v27, m6
        sub r21, r25, r31 | vst v10, 3690(r2), m7
        vsra.16 v19, v30, v8, m6
        nop
        lui r14, 64865 | vldg v24, r1, v31, m1 | viota.16 v20, m0
        bne.t r22, r27, l16
        nop
        add r19, r18, r10 | vfsh v7, v24, v18, r14, m6
        sltiu r12, r5, -9262 | lb r21, 2779(r2) | vand.8 v0, v18, v2, m4 | vcupd v27, v19, m1
l16:
        nop
        li r26, 0x8006
        li r27, 579
        li r28, 0x244
        lw r31, 2172(r2) | mor m7, m0, m6 | vguard v26, r26, r27, r28, ctx2, 7
        loopi 1, l17
l17: sltiu r16, r16, 1
        sw r14, 1128(r2) | vminu.8 v1, v6, v13, m4
        bltu r14, r24, l18
        sb r9, 3538(r2) | vfsh v19, v23, v25, r12, m5
        sb r22, 3215(r2)
l18:
        sll r15, r2, r17 | vst v31, 3212(r2), m6 | vfshi v27, v23, v31, 55, m3 | vcupd v6, v5, m2
        slti r31, r24, -6414 | vcupd v8, v14, m1
        vst v10, 1549(r2), m7 | vsra.16 v12, v15, v8, m1
        sub r15, r9, r8 | vld v17, 298(r1), m3 | vmin.8 v26, v13, v25, m7
        lw r12, 2244(r1)
        slli r8, r22, 30 | vld v14, 2268(r1), m1 | vsra.32 v27, v23, v14, m7 | vcupd v11, v3, m0
        slti r30, r29, -6426 | vld v13, 2494(r1), m3
        or r31, r3, r24 | lw r15, 1752(r1) | vcupd v15, v6, m2
        srli r6, r31, 27 | vsel v24, v15, v0, m0 | vcupd v20, v2, m2
        sltiu r10, r16, -16590 | vcomp.8 v23, v13, m6 | vcupd v10, v15, m3
        addi r15, r30, 4140 | viota.16 v2, m2 | vcupd v8, v2, m2
        slti r20, r12, -4 | sh r22, 866(r2) | viota.16 v0, m6 | vcupd v14, v21, m5
        li r5, 2683
        exsetr r5
        li r26, 0x8cc3
        li r27, 512
        li r28, 0x2a6
        slti r13, r0, 32566 | vguard v26, r26, r27, r28, ctx2, 1
        vld v0, 3300(r1), m2 | vmax.32 v9, v22, v4, m3 | csum r10, r1, r4, r12
        bgeu r7, r8, l19
        lui r17, 1136 | vbcst.16 v25, r23, m6 | vcupd v30, v11, m4
l19:
        li r26, 0x8769
        li r27, 118
        li r28, 0x76
        addi r10, r25, 3512 | vguard v5, r26, r27, r28, ctx0, 4
        lui r8, 26827 | vmin.8 v5, v27, v22, m2
        srli r25, r5, 13 | vmin.32 v25, v23, v20, m6 | ccrc r19, r1, r4, ctx1
        or r15, r26, r8 | vcmp.ne.32 m5, v3, v7, m4 | vcupd v15, v29, m6
        li r26, 0x5f40
        li r27, 512
        li r28, 0x208
        slti r10, r14, 14641 | lbu r31, 76(r1) | vguard v15, r26, r27, r28, ctx3, 8
        add r19, r10, r15 | viota.32 v9, m2
        sltu r14, r26, r22 | vld v29, 2994(r1), m5
        min r18, r30, r18 | vsel v6, v27, v4, m3
        vadd.32 v13, v29, v24, m1
        min r15, r26, r11 | vld v24, 906(r2), m3 | vcmp.leu.8 m5, v30, v31, m5 | ccrc r20, r1, r4, ctx0
        lui r31, 48962 | vst v10, 184(r2), m3 | vaddi.8 v29, v19, 28, m7 | vcupd v22, v27, m5
        maxu r30, r29, r30 | vsrl.16 v17, v28, v4, m1 | vcupd v18, v14, m5
        dbset r10
        or r6, r27, r25 | vcupd v14, v18, m6
        vmaxu.8 v19, v26, v3, m2
        slli r17, r20, 19 | lw r15, 1076(r1) | vand.8 v18, v21, v5, m0 | vcupd v30, v10, m4
        li r26, 0x638
        li r27, 79
        li r28, 0x51
        vld v24, 2045(r1), m3 | vcmp.lt.8 m2, v30, v20, m3 | vguard v27, r26, r27, r28, ctx3, 5
        vld v5, 3683(r1), m6 | vcupd v12, v5, m7
        sltu r30, r6, r13 | vmin.16 v5, v13, v18, m1 | vcupd v24, v23, m7
        srli r10, r0, 11 | vfshi v8, v5, v31, 54, m6 | vcupd v27, v30, m4
        sra r7, r17, r8 | vmin.16 v3, v22, v14, m2
        vldg v4, r2, v31, m1 | vcupd v5, v8, m4
        li r26, 0x68e6
        li r27, 349
        li r28, 0x1c3
        min r16, r6, r0 | vfshi v13, v12, v4, 3, m2 | vguard v20, r26, r27, r28, ctx0, 7
        add r15, r9, r28 | vcupd v1, v9, m4
        bgeu.t r31, r31, l20
        minu r6, r15, r10 | lhu r25, 14(r1) | vxor.8 v23, v10, v17, m1
l20:
        nop
        sra r22, r6, r13 | vst v1, 3948(r2), m6 | vsel v18, v30, v30, m5
        srli r22, r14, 12 | sb r7, 1006(r2) | vcmp.le.32 m4, v13, v27, m5 | vcupd v28, v23, m0
        loopi 2, l21
        slti r9, r26, -32083 | vld v12, 798(r2), m4 | vxor.32 v23, v14, v1, m3
l21: sltiu r6, r22, 1 | sw r7, 3648(r2) | vslli.8 v3, v5, 8, m2 | vcupd v22, v5, m0
        xori r24, r22, 48770 | sh r0, 3612(r2) | vcmp.leu.16 m1, v17, v3, m7 | vcupd v14, v10, m0
        nop
        lh r13, 1856(r1) | vcmp.leu.8 m4, v8, v9, m6 | vcupd v2, v24, m1
; guard that faults (distance), resumed behind it
        li r26, 0x4a97
        li r27, 501
        li r28, 0x1f4
        lbu r7, 3036(r2) | vguard v19, r26, r27, r28, ctx2, 7
guard_resume:
        lui r8, 55808 | vld v9, 1663(r2), m5 | vmin.8 v4, v8, v1, m1 | vcupd v30, v9, m2
        lh r29, 2962(r2) | vfsh v26, v25, v30, r20, m7
        bge.t r16, r16, l22
        slti r7, r18, 25803 | vsra.32 v9, v14, v21, m1 | vcupd v10, v26, m6
        vcupd v16, v31, m6
l22:
        vand.16 v13, v24, v7, m1 | vcupd v28, v9, m7
        sra r18, r21, r16 | vsll.16 v20, v25, v18, m3
        lh r30, 3364(r1) | vcupd v16, v1, m4
        sw r23, 1144(r2)
        and r6, r29, r15 | vcupd v22, v14, m3
        lhu r30, 1924(r2) | vmax.8 v14, v22, v3, m5
        nop
        andi r9, r8, 18944 | vst v6, 1735(r2), m3 | vcmp.leu.8 m6, v6, v5, m5 | vcupd v4, v26, m7
        srai r18, r8, 30 | lbu r14, 4004(r2) | vcmp.le.16 m1, v2, v0, m5 | csum r23, r1, r3, r25
        li r26, 0x89ca
        li r27, 65
        li r28, 0x49
        srai r23, r9, 15 | vldg v1, r1, v31, m7 | vor.16 v23, v30, v27, m0 | vguard v24, r26, r27, r28, ctx1, 3
        lh r22, 3304(r1) | vcomp.32 v15, v27, m2 | vcupd v23, v16, m1
        slti r8, r22, 24793 | vld v3, 3479(r2), m5 | vcmp.leu.8 m2, v4, v11, m7 | csum r14, r1, r4, r11
        li r5, 0xFFFF
        exsetr r5
        addi r20, r18, 7086 | lh r11, 1050(r1) | vsub.32 v19, v11, v29, m6 | vcupd v22, v22, m3
        li r26, 0x8402
        li r27, 192
        li r28, 0xc0
        min r12, r0, r3 | vadd.8 v7, v4, v9, m3 | vguard v27, r26, r27, r28, ctx0, 3
        blt.t r3, r28, l23
        addi r24, r8, -17867 | sw r7, 1296(r2) | vfsh v9, v17, v26, r1, m4 | vcupd v11, v3, m5
        nop
        nop
l23:
        loopi 0, l24
        vsub.8 v5, v15, v14, m1
        sb r18, 2278(r2) | vfshi v19, v7, v10, 59, m6 | vcupd v5, v27, m1
l24: slti r15, r16, 14367 | vld v25, 2402(r1), m5 | vsel v20, v12, v2, m6
        blt.t r30, r20, l25
        lw r21, 3284(r1) | vandn.8 v9, v18, v7, m5
        srai r12, r26, 5 | lhu r10, 2532(r2) | vsrl.16 v9, v5, v14, m3 | vcupd v16, v0, m4
        vld v9, 2500(r1), m4
l25:
        slti r24, r5, 4 | vst v21, 3423(r2), m5 | vshuf.8 v16, v15, v26, m2 | vcupd v2, v15, m3
        add r9, r13, r26 | sw r23, 3096(r2) | vcupd v22, v24, m1
        li r5, 55514
        exsetr r5
        lui r8, 49473 | lbu r20, 2882(r2) | vfshi v23, v27, v15, 59, m5 | vcupd v0, v9, m3
        vcupd v22, v23, m0
        sw r26, 3820(r2)
        li r26, 0x3335
        li r27, 381
        li r28, 0x198
        vld v18, 4017(r2), m7 | vfsh v5, v26, v14, r7, m3 | vguard v22, r26, r27, r28, ctx1, 2
        srli r8, r2, 15 | lhu r7, 350(r1) | vcmp.lt.32 m4, v9, v31, m2
        dbset r7
        vld v23, 955(r1), m2 | viota.32 v24, m5 | vcupd v4, v28, m4
        lui r8, 594 | vld v6, 2992(r2), m3 | vsll.8 v25, v4, v5, m3 | vcupd v19, v2, m2
        slt r9, r13, r17 | sw r28, 2412(r2)
        lui r24, 10992 | vmaxu.8 v22, v27, v6, m1
        vld v5, 251(r1), m4 | vaddi.8 v21, v22, 31, m5 | ccrc r6, r1, r4, ctx1
        min r12, r15, r26 | sh r10, 176(r2) | vcmp.lt.8 m5, v6, v3, m4
        maxu r22, r9, r31 | vldg v11, r2, v31, m4
        minu r12, r17, r15 | vst v17, 2933(r2), m3 | vcupd v2, v14, m3
        sltiu r19, r27, -6209 | vcupd v30, v23, m1
        andi r22, r23, 55272 | vld v12, 3502(r1), m3
        srli r17, r25, 13 | vext r15, v18, 10
        min r24, r13, r6 | lw r10, 3088(r2) | viota.8 v26, m5
        addi r8, r29, -14595 | sb r15, 1581(r2) | vmin.8 v5, v10, v0, m5 | vcupd v24, v12, m3
        vst v31, 2070(r2), m6 | vext r29, v19, 9 | ccrc r10, r1, r4, ctx3
        li r5, 0xFFFF
        exsetr r5
        vld v12, 843(r1), m6 | vcupd v2, v25, m1
        blt.t r11, r2, l26
        or r17, r13, r8 | vld v15, 3875(r2), m4 | vsrl.32 v21, v28, v1, m7 | ccrc r18, r1, r4, ctx0
        sltiu r31, r1, 11806 | sb r20, 3956(r2)
        slli r25, r2, 30 | vst v27, 994(r2), m6
l26:
        vcupd v19, v21, m0
        vsts v14, r2, v31, m0 | ccrc r17, r1, r3, ctx3
        maxu r16, r25, r11 | sh r14, 668(r2) | vmin.8 v27, v25, v7, m4 | vcupd v10, v27, m7
        or r31, r30, r8 | vandn.32 v29, v16, v22, m5 | csum r13, r1, r4, r16
        slt r25, r16, r18 | lbu r21, 2756(r1) | viota.8 v12, m4 | ccrc r29, r1, r4, ctx3
        lbu r20, 3131(r1)
        add r11, r0, r27 | vcmp.eq.32 m3, v8, v24, m1 | vcupd v5, v27, m6
        li r26, 0x685c
        li r27, 64
        li r28, 0x40
        and r10, r21, r12 | sb r23, 3625(r2) | vadd.8 v5, v24, v8, m0 | vguard v19, r26, r27, r28, ctx3, 5
        csum r11, r1, r4, r23
        bne r29, r1, l27
        lhu r10, 2100(r2) | vcmp.ltu.32 m4, v27, v17, m7 | ccrc r16, r1, r4, ctx0
        minu r12, r11, r25 | sb r14, 3386(r2) | vmax.16 v9, v7, v24, m7
        sltiu r21, r3, -3 | sw r20, 3516(r2) | vcupd v19, v8, m0
l27:
        vst v11, 2724(r2), m0 | vcmp.leu.32 m7, v23, v30, m0 | vcupd v1, v17, m5
        vcmp.leu.16 m1, v12, v14, m2 | vcupd v6, v11, m4
        li r26, 0x49d5
        li r27, 80
        li r28, 0x58
        vst v29, 2414(r2), m2 | vguard v17, r26, r27, r28, ctx3, 5
        lhu r24, 2004(r1) | vsel v20, v16, v7, m4
        min r10, r16, r2
        vsll.8 v5, v29, v2, m6 | vcupd v16, v8, m2
        add r29, r3, r28 | vor.32 v11, v13, v28, m3 | vcupd v28, v17, m4
        bltu r4, r30, l28
        lui r9, 58973 | lh r31, 2382(r2)
        sltu r8, r30, r16 | sb r24, 1366(r2)
        max r14, r26, r4 | vcmp.leu.32 m3, v24, v2, m1 | vcupd v10, v25, m0
l28:
        sub r6, r15, r8 | lhu r31, 1654(r1) | vsll.32 v17, v1, v2, m7
        slti r15, r5, 2 | lh r29, 128(r2) | vmax.32 v2, v31, v5, m2 | vcupd v24, v31, m4
        or r15, r3, r22 | vcupd v6, v9, m4
        lui r21, 49720 | vaddi.32 v6, v26, 20, m3 | vcupd v13, v8, m6
        vxor.32 v22, v30, v31, m2 | csum r8, r1, r4, r15
        sra r11, r8, r3 | vldg v15, r2, v31, m0 | vminu.32 v3, v11, v24, m7
        andi r17, r5, 47618 | vandn.32 v4, v23, v19, m0 | vcupd v24, v6, m0
        sltiu r12, r23, -8612 | vld v17, 3300(r2), m2 | vext r11, v8, 9 | vcupd v6, v3, m3
        li r26, 0x856d
        li r27, 57
        li r28, 0x41
        add r25, r12, r21 | vst v10, 90(r2), m4 | vfshi v5, v4, v13, 30, m2 | vguard v23, r26, r27, r28, ctx2, 4
        sb r26, 713(r2) | vcupd v14, v15, m0
        slti r11, r27, -6169 | vcupd v11, v8, m6
        lw r29, 116(r1)
        slti r18, r31, -7533 | vst v11, 2603(r2), m4 | vfshi v0, v4, v24, 42, m0
        sltiu r20, r2, -25535 | lbu r13, 2287(r2) | mor m6, m4, m4 | vcupd v23, v6, m5
        xori r13, r6, 59138 | sb r25, 345(r2) | vsll.32 v17, v12, v31, m5 | vcupd v0, v15, m7
        minu r11, r25, r6 | vcomp.32 v11, v18, m3 | vcupd v10, v9, m2
        xor r30, r31, r12 | vst v12, 722(r2), m5 | vadd.8 v27, v7, v20, m4 | vcupd v19, v24, m6
        vsubi.16 v10, v29, 28, m6 | vcupd v16, v19, m6
        slt r17, r8, r13 | lbu r19, 3096(r2) | vfshi v15, v8, v4, 57, m5 | vcupd v3, v3, m3
        li r26, 0x80c0
        li r27, 512
        li r28, 0x256
        srli r31, r0, 3 | lb r13, 1746(r2) | vguard v24, r26, r27, r28, ctx0, 6
        sh r22, 1938(r2) | vsll.8 v3, v21, v16, m0
        loopi 4, l29
        srl r22, r3, r10 | vld v0, 190(r1), m6 | vcupd v9, v14, m6
        vadd.32 v4, v12, v22, m5 | vcupd v19, v27, m4
        lui r11, 90 | vst v28, 393(r2), m0 | vxori.32 v29, v11, 20, m3
        slti r21, r3, -5 | vcmp.ltu.16 m1, v28, v8, m4 | vcupd v7, v5, m6
l29: srai r19, r22, 31 | vld v26, 3078(r2), m7 | vadd.32 v12, v8, v3, m4 | vcupd v11, v13, m4
        vmaxui.8 v10, v10, 26, m2 | vcupd v9, v14, m6
        slli r13, r10, 7 | vsrl.32 v0, v2, v11, m0 | vcupd v9, v23, m6
        sltiu r31, r17, -5 | vcmp.lt.8 m6, v5, v23, m5
        vsts v31, r2, v31, m4 | vcmp.ne.32 m4, v24, v30, m2 | vcupd v5, v25, m6
        loopi 4, l30
        vadd.16 v6, v16, v15, m5 | vcupd v29, v16, m5
l30: slti r31, r0, -3 | vst v23, 3333(r2), m6 | vor.8 v11, v14, v7, m3 | vcupd v2, v26, m5
        bge r13, r3, l31
        slti r9, r2, -4335 | vsts v18, r2, v31, m2 | vsll.32 v23, v14, v14, m1
        slt r25, r22, r3 | vfshi v22, v15, v19, 41, m4
        srai r25, r9, 19 | vldg v16, r2, v31, m4 | vcmp.eq.32 m5, v0, v7, m4
l31:
        lui r10, 16900 | sh r14, 2242(r2) | vcmp.eq.32 m5, v11, v31, m7 | ccrc r15, r1, r4, ctx0
        and r31, r8, r25 | vld v10, 2757(r2), m0 | vcupd v24, v17, m0
        li r26, 0x4e0f
        li r27, 79
        li r28, 0x4f
        vguard v16, r26, r27, r28, ctx1, 1
        lbu r16, 931(r1) | vcupd v0, v4, m4
        halt
        .org 3968
        jmp guard_resume
