; Batched forwarding program
;
; Each pass takes up to 16 frames with one rxpop, one frame per lane, rewrites
; their headers in place and queues one tx descriptor per frame. It runs until
; the host halts it.

        .equ NATIVE_VLAN, 100
        .equ DIGEST_LIMIT, 9194

; CRC-32C for the digest of lane 0
        crcctx ctx0, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21

; Constants, one per vector
        li r1, 0x3FFFF
        vbcst.32 v16, r1
        li r1, 0xFFF
        vbcst.32 v17, r1
        li r1, 0x8100
        vbcst.32 v18, r1
        vbcst.32 v19, r0
        li r1, 0x0800
        vbcst.32 v20, r1
        li r1, 0x86DD
        vbcst.32 v21, r1
        li r1, NATIVE_VLAN
        vbcst.32 v22, r1
        li r1, 0x01000000
        vbcst.32 v23, r1
        li r1, 0xFFFF0000
        vbcst.32 v24, r1
        li r1, 0x03FFFFFF
        vbcst.32 v25, r1
        li r1, 0x34000000
        vbcst.32 v26, r1
        li r1, 0x2C000000
        vbcst.32 v27, r1
        vaddi.32 v28, v19, 2
        vaddi.32 v29, v19, 4
        vaddi.32 v30, v19, 6
        li r9, DIGEST_LIMIT

; Clear the working vectors, whose lanes without a frame keep their value
        vbcst.32 v0, r0
        vbcst.32 v1, r0
        vbcst.32 v2, r0
        vbcst.32 v3, r0
        vbcst.32 v4, r0
        vbcst.32 v5, r0
        vbcst.32 v6, r0
        vbcst.32 v7, r0
        vbcst.32 v8, r0
        vbcst.32 v9, r0
        vbcst.32 v10, r0
        vbcst.32 v11, r0
        vbcst.32 v12, r0
        vbcst.32 v13, r0
        vbcst.32 v14, r0
        vbcst.32 v15, r0

; Take the next frames, and wait while none is there
batch:  rxpop v1
        vcmp.lt.32 m1, v1, v19
        mgetl r5, m1
        beq r5, r0, batch

; Ethernet header and the moved MAC words
        vand.32 v2, v1, v16
        vaddi.32 v3, v2, 4
        vxtr v4, v2, 96, 32, m1
        vxtr v5, v3, 96, 16, m1
        vxtr v6, v2, 0, 32, m1
        vxtr v7, v2, 32, 32, m1
        vxtr v8, v2, 64, 32, m1

; Tag, popped tag and network header
        vsrli.32 v9, v4, 16
        vand.32 v10, v4, v17
        vcmp.eq.32 m2, v9, v18
        mand m2, m2, m1
        vcmp.eq.32 m3, v10, v22
        mand m3, m3, m2
        vsel v9, v5, v9, m2
        vaddi.32 v11, v2, 14
        vaddi.32 v11, v2, 18, m2
        vxtr v12, v11, 0, 32, m1
        vxtr v13, v11, 64, 32, m1
        vxtr v14, v11, 56, 8, m1

; IPv4 and IPv6 lanes, less those whose TTL or hop limit runs out
        vsrli.32 v15, v12, 28
        vcmp.eq.32 m4, v9, v20
        vcmp.eq.32 m5, v15, v29
        mand m4, m4, m5
        mand m4, m4, m1
        vcmp.eq.32 m5, v9, v21
        vcmp.eq.32 m6, v15, v30
        mand m5, m5, m6
        mand m5, m5, m1
        vsrli.32 v15, v13, 24
        vsel v15, v15, v14, m4
        vcmp.ltu.32 m6, v15, v28
        mor m7, m4, m5
        mand m6, m6, m7
        mandn m4, m4, m6
        mandn m5, m5, m6

; Decrement the TTL and update the header checksum
        vsub.32 v10, v13, v23
        vsrli.32 v3, v13, 16
        vand.32 v0, v10, v24
        vor.32 v3, v3, v0
        vcupd v10, v3, m4
        vins v10, v11, 64, 32, m4

; Decrement the hop limit
        vsubi.32 v14, v14, 1
        vins v14, v11, 56, 8, m5

; Move the MAC addresses over a popped tag
        vins v8, v2, 96, 32, m3
        vins v7, v2, 64, 32, m3
        vins v6, v2, 32, 32, m3

; Queue the descriptors: forward to the end less the FCS, or drop
        vand.32 v0, v1, v25
        vaddi.32 v0, v0, 4, m3
        vor.32 v3, v0, v26
        vor.32 v0, v0, v27
        vsel v3, v0, v3, m6
        txpush v3, v19, m1

; Digest of the IPv4 packet of lane 0
        mgetl r6, m4
        andi r6, r6, 1
        beq r6, r0, batch
        vext r7, v11, 0
        vext r8, v12, 0
        andi r8, r8, 0xFFFF
        minu r8, r8, r9
        ccrcsum r10, r7, r8, r0, ctx0
        jmp batch
