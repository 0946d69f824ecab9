; Field extract and insert that start in the last word below the ingress ring
; and run into its first word, which frame 0 has written and still holds; a
; 64-byte load across the same bytes goes first
;! frame 64
;! data 0x1ffc0 64 random
        li r1, 0x1
        msetl m1, r1
spin:   rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, spin
wait:   rxstat v6, v1, m1
        vext r8, v6, 0
        bge r8, r0, wait
        li r6, 0x1FFF0
        vld v10, 0(r6)
        li r6, 0x1FFFE
        vbcst.32 v2, r6
        vxtr v11, v2, 0, 24, m1
        vext r9, v11, 0
        vbcst.32 v3, r5
        vins v3, v2, 12, 17, m1
        vld v12, 0(r6), m1
        vext r10, v12, 0
        halt
