; A release behind a CRC whose reads answer late: frames 1 to 15 fill the ring,
; so frame 16 wraps onto frame 0 and ingress holds it off until frame 0 is
; released. A 64 KB CRC ahead of the CRC of frame 0 delays that CRC's reads by
; about a thousand cycles, and the release queued right behind must wait for
; them, or frame 16 overwrites the bytes first and the CRC differs from the model
;! frame 9216
;! frame 7900 count=15
;! frame 9000
;! data 0x0 65536 random
;! expect_sreg 18 0x20000
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0x1
        msetl m1, r1
        li r2, 0x3FFFF

; take frame 0, then frames 1 to 15, and wait for tlast of frame 15
first:  rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, first
        li r9, 15
next:   rxpop v3, m1
        vext r7, v3, 0
        beq r7, r0, next
        addi r9, r9, -1
        bne r9, r0, next
last:   rxstat v4, v3, m1
        vext r8, v4, 0
        bge r8, r0, last

; long CRC, then the CRC of frame 0 without its FCS, then the release
        li r10, 65535
        ccrc r11, r0, r10, ctx0
        and r13, r5, r2
        li r14, 9212
        ccrc r15, r13, r14, ctx0
        li r3, 0x03FFFFFF
        vbcst.32 v20, r3
        li r4, 0x2C000000
        vbcst.32 v21, r4
        vand.32 v5, v1, v20, m1
        vor.32 v5, v5, v21, m1
        vbcst.32 v6, r0
        txpush v5, v6, m1

; frame 16 arrives once the release has taken effect
wrap:   rxpop v7, m1
        vext r16, v7, 0
        beq r16, r0, wrap
done:   rxstat v8, v7, m1
        vext r17, v8, 0
        bge r17, r0, done
        and r18, r16, r2
        add r19, r15, r11
        halt
