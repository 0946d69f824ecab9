; Producer and consumer pairs through the scoreboard, back to back
;! data 0x0 1024 random
;! data 0x2000 512 zero
;! check 0x2000 512
        li r1, 0x100
        li r2, 0x2000
; slot-0 result into every slot
        addi r3, r1, 8
        lw r4, 0(r3)
        addi r5, r1, 16
        vbcst.32 v1, r5
        li r6, 96
; load result into every slot
        lw r8, 4(r1)
        add r9, r8, r8
        lw r10, 8(r1)
        andi r10, r10, 0x3FC
        lw r11, 0(r10)
        lw r12, 12(r1)
        vbcst.8 v2, r12
        lhu r13, 20(r1)
        andi r13, r13, 0xFF
; vector load into slot 2 and into a store
        vld v3, 3(r1)
        vadd.16 v4, v3, v3
        vld v5, 70(r1)
        vst v5, 0(r2)
        vld v6, 200(r1)
        vcupd v6, v3
; vector ALU result into a store, a gather index and slot 3
        vadd.32 v7, v3, v5
        vst v7, 64(r2)
        viota.32 v8
        vslli.32 v8, v8, 3
        vldg v9, r1, v8
        vxor.32 v10, v9, v5
        vcupd v10, v7
; mask result into a branch, a vector op, a store and EXEC
        vcmp.ltu.8 m1, v3, v5
        bany m1, over1
over1:  vcmp.lt.32 m2, v5, v3
        vbcst.32 v11, r0
        vadd.8 v11, v3, v5, m2
        vcmp.ne.8 m3, v3, v5
        vst v11, 128(r2), m3
        vcmp.eq.32 m4, v8, v8
        exset m4
; lane moves into slot 0 and slot 1
        vext r15, v5, 3
        add r16, r15, r15
        vext r17, v8, 9
        lw r18, 0(r17)
        mgetl r19, m1
        sw r19, 192(r2)
; incremental update into slot 2 and a store
        vcupd v6, v5
        vadd.32 v13, v6, v6
        vcupd v13, v3
        vst v13, 256(r2)
; write after write from slots of different latency
        addi r28, r0, 5
        addi r28, r28, 5
        lw r29, 0(r1)
        addi r29, r29, 1
        vld v14, 0(r1)
        vadd.8 v14, v14, v3
        vcupd v14, v3
        vld v14, 64(r1)
; write after read
        add r30, r28, r29 | lw r28, 4(r1)
        vadd.8 v15, v14, v3 | vld v14, 5(r1)
        halt
