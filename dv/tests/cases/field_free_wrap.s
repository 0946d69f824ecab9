; Field extracts and an insert below the ingress ring that run into their next
; word, issued while the ring's first word is unwritten free space. Frame 0 is
; dropped and frame 1 is held, and no third frame comes, so the unwritten bytes
; run from behind frame 1 over the ring's top and through its base up to frame 1.
; None of these fields touches a ring byte, so none of them may wait.
;! frame 64
;! frame 64
;! data 0x0 128 random
;! data 0x4000 256 random
;! data 0x1ff80 128 random
;! check 0x4000 256
;! expect_sreg 9 0
;! expect_sreg 10 0x20088
        li r1, 0x1
        msetl m1, r1
        li r2, 0x3FFFF

; take frames 0 and 1 and wait for tlast of frame 1
first:  rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, first
second: rxpop v3, m1
        vext r6, v3, 0
        beq r6, r0, second
last:   rxstat v4, v3, m1
        vext r8, v4, 0
        bge r8, r0, last

; drop frame 0, then wait until its status reads as released
        li r3, 0x03FFFFFF
        vbcst.32 v20, r3
        li r4, 0x2C000000
        vbcst.32 v21, r4
        vand.32 v5, v1, v20, m1
        vor.32 v5, v5, v21, m1
        vbcst.32 v6, r0
        txpush v5, v6, m1
gone:   rxstat v7, v1, m1
        vext r9, v7, 0
        bne r9, r0, gone
        and r10, r6, r2

; lanes one word apart, each at the last byte of its word
        viota.32 v9
        vslli.32 v9, v9, 2
        li r11, 0x4003
        vbcst.32 v2, r11
        vadd.32 v8, v9, v2
        vxtr v10, v8, 7, 2
        vxtr v11, v8, 0, 32
        vxtr v12, v8, 5, 20
        vxtr v13, v8, 1, 9

; the same at the bottom of data memory
        li r11, 0x3
        vbcst.32 v2, r11
        vadd.32 v8, v9, v2
        vxtr v14, v8, 7, 2
        vxtr v15, v8, 0, 32
        vxtr v16, v8, 3, 26

; lanes up to the word below 0x1fffc, the last one ending in 0x1fffc
        li r11, 0x1FFBF
        vbcst.32 v2, r11
        vadd.32 v8, v9, v2
        vxtr v17, v8, 7, 2
        vxtr v18, v8, 0, 32
        vxtr v19, v8, 6, 11

; word-aligned lanes whose fields start in byte 3
        li r11, 0x4040
        vbcst.32 v2, r11
        vadd.32 v8, v9, v2
        vxtr v22, v8, 28, 8
        vxtr v23, v8, 31, 32

; insert across words, then read it back
        li r11, 0x4083
        vbcst.32 v2, r11
        vadd.32 v8, v9, v2
        vins v11, v8, 4, 12
        vxtr v24, v8, 4, 12
        vxtr v25, v8, 0, 32
        halt
