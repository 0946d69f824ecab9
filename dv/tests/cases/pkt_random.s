; Random frames forwarded in batches of up to 16: each frame's descriptor comes
; from a random recipe (end kind, ring offset 0 to 15, kind-0 length up to 31,
; FCS, staged segment first or second, staged metadata), and every descriptor
; releases its own frame. Ingress has random gaps inside frames, and egress is
; ready 60 % of cycles.
;! frames_random 48 60 1600 bad=15 long=4
;! rx_valid_pct 80
;! tx_ready_pct 60
;! data 0x100 1024 random
;! data 0x1000 4096 random
        li r20, 48
        li r9, 0x1000
        li r10, 0x1004
        li r11, 0x1008
        li r12, 0x100C
        li r1, 0x3FFFF
        vbcst.32 v21, r1
        li r1, 0x03FC0000
        vbcst.32 v22, r1
        li r1, 0xDC000000
        vbcst.32 v23, r1
        li r1, 0x20000000
        vbcst.32 v24, r1
        li r1, 0x401F
        vbcst.32 v25, r1
        li r1, 0xF
        vbcst.32 v26, r1
        li r1, 0x1FF
        vbcst.32 v27, r1
        li r1, 0xFF
        vbcst.32 v28, r1
        li r1, 0x100
        vbcst.32 v29, r1
        vbcst.32 v30, r0
batch:  rxpop v1
        vcmp.ne.32 m1, v1, v30
        mgetl r5, m1
        beq r5, r0, batch
; the frames of a batch fill the lowest lanes
count:  addi r20, r20, -1
        srli r5, r5, 1
        bne r5, r0, count
; recipe, segment, metadata low and high of each frame, 16 bytes per frame number
        vsrli.32 v2, v1, 18, m1
        vand.32 v2, v2, v28, m1
        vslli.32 v2, v2, 4, m1
        vldg v3, r9, v2, m1
        vldg v4, r10, v2, m1
        vldg v5, r11, v2, m1
        vldg v6, r12, v2, m1
; word A: start plus offset, frame number, recipe flags, release
        vsrli.32 v7, v3, 8, m1
        vand.32 v7, v7, v26, m1
        vand.32 v8, v1, v21, m1
        vadd.32 v8, v8, v7, m1
        vand.32 v9, v1, v22, m1
        vor.32 v8, v8, v9, m1
        vand.32 v9, v3, v23, m1
        vor.32 v8, v8, v9, m1
        vor.32 v8, v8, v24, m1
; word B, and a staged segment of up to 255 bytes from 0x100 to 0x4FE
        vand.32 v10, v3, v25, m1
        vand.32 v11, v4, v27, m1
        vadd.32 v11, v11, v29, m1
        vsrli.32 v12, v4, 9, m1
        vand.32 v12, v12, v28, m1
        vslli.32 v12, v12, 18, m1
        vor.32 v11, v11, v12, m1
        txseg v11, m1
        txmeta v5, v6, m1
        txpush v8, v10, m1
        blt r0, r20, batch
        halt
