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
        li r1, 0x8100
        vbcst.32 v18, r1
        vbcst.32 v19, r0
        li r1, 0x08004
        vbcst.32 v20, r1
        li r1, 0x86DD6
        vbcst.32 v21, r1
        li r1, NATIVE_VLAN
        vbcst.32 v22, r1
        li r1, 0x01000000
        vbcst.32 v23, r1
        li r1, 0x0100
        vbcst.32 v24, r1
        li r1, 0xB4000000
        vbcst.32 v26, r1
        li r1, 0xAC000000
        vbcst.32 v27, r1
        li r1, 0xFFF
        vbcst.32 v0, r1
        li r1, 0xFF
        vbcst.32 v25, r1
        vaddi.32 v28, v19, 2
        li r9, DIGEST_LIMIT

; Clear the registers that masked extracts keep, and the bytes that lanes
; without a frame read, at address 0
        vbcst.32 v4, r0
        vbcst.32 v5, r0
        vbcst.32 v9, r0
        vst v19, 0(r0)

; Take the first frames; a lane without one gets start 0 and matches no rule
        rxpop v1
batch:  vand.32 v2, v1, v16 | dbrd r6

; Read bytes 12 to 29 in five words, before the tag is known
        vcmp.lt.32 m1, v1, v19 | vxtr v4, v2, 96, 32
        vaddi.32 v3, v2, 14 | andi r6, r6, 1
        vaddi.32 v11, v2, 18
        vxor.32 v12, v1, v26
        vxor.32 v13, v1, v27 | vxtr v5, v3, 16, 32
        mxor m6, m6, m6 | vxtr v6, v3, 48, 32
        vxtr v7, v3, 64, 32
        vxtr v8, v3, 96, 32

; Split them: outer type, VLAN ID, type and version behind no tag and behind a tag,
; total lengths, TTLs and hop limits
        vsrli.32 v9, v4, 16
        vand.32 v10, v4, v0
        vsrli.32 v14, v4, 12
        vsrli.32 v15, v5, 12
        vsrli.32 v17, v6, 16
        vsrli.32 v29, v7, 24
        vand.32 v30, v7, v25
        vsrli.32 v31, v8, 24

; Decrement the TTL and update the checksum at both offsets
        vsub.32 v7, v7, v23
        vsub.32 v8, v8, v23
        vcupd v7, v24

; Tag and popped tag, and the MAC words of a popped tag
        vcmp.eq.32 m2, v9, v18 | vcupd v8, v24
        vcmp.eq.32 m3, v10, v22
        vcmp.eq.32 m4, v14, v20
        vcmp.eq.32 m5, v14, v21
        mand m3, m3, m2
        vand.32 v10, v17, v25 | vxtr v4, v2, 0, 32, m3
        vsrli.32 v6, v5, 16 | vxtr v5, v2, 32, 32, m3
        vsel v29, v31, v29, m2 | vxtr v9, v2, 64, 32, m3

; IPv4 and IPv6 by type and version, tagged lanes again, then drop or keep
; them by TTL or hop limit
        vcmp.eq.32 m4, v15, v20, m2
        vcmp.eq.32 m5, v15, v21, m2
        vsel v10, v30, v10, m2
        vcmp.ltu.32 m6, v29, v28, m4
        vcmp.ltu.32 m6, v10, v28, m5
        vcmp.leu.32 m4, v28, v29, m4
        vcmp.leu.32 m5, v28, v10, m5

; Write the TTL with its checksum and the hop limit, and pop the tag
        vsel v7, v8, v7, m2
        vsel v11, v11, v3, m2
        vsubi.32 v10, v10, 1
        vsel v6, v17, v6, m2 | vins v9, v2, 96, 32, m3
        vsel v12, v13, v12, m6 | vins v5, v2, 64, 32, m3
        vaddi.32 v12, v12, 4, m3 | vins v4, v2, 32, 32, m3
        vsel v6, v6, v19, m4 | vins v7, v11, 64, 32, m4
        vext r7, v11, 0 | vins v10, v11, 56, 8, m5
        vext r8, v6, 0 | rxpop v1

; Digest of lane 0 when the host asks for it with bit 0 of its doorbell: the
; IP packet when lane 0 is forwarded IPv4, nothing otherwise; then the
; descriptors: forward to the end less the FCS, or drop
        beq.t r6, r0, push
        minu r8, r8, r9
        ccrcsum r10, r7, r8, r0, ctx0
push:   txpush v12, v19, m1 | jmp batch
