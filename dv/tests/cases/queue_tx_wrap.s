; Sixteen frames pushed again and again in 16-lane txpush bundles while
; egress is held back and released in phases of random length, so that the
; tx queue fills to its depth and wraps about a dozen times. Each round moves
; the kind-0 lengths on by 3 bytes and flips the FCS append, so that a stale
; queue entry sends a frame the model does not expect. The last descriptor
; only releases the ring through frame 15.
;! frame 300 count=16
;! rx_start before
;! tx_ready_pattern 50 400 10 120
;! watchdog 20000
        rxpop v1
        li r1, 0x03FFFFFF
        vbcst.32 v20, r1
        li r2, 0x10000000
        vbcst.32 v21, r2
        li r3, 60
        vbcst.32 v5, r3
        li r4, 3
        vbcst.32 v6, r4
        li r5, 0x03FC0000
        vbcst.32 v22, r5
        li r6, 0x2C000000
        vbcst.32 v23, r6
        li r7, 0x8000
        msetl m1, r7
        vbcst.32 v30, r0

; Word A: start and frame number, end kind 0, FCS appended
        vand.32 v2, v1, v20
        vor.32 v2, v2, v21
; Word B: 60 + 4 x lane bytes
        viota.32 v4
        vslli.32 v4, v4, 2
        vadd.32 v4, v4, v5

; 24 rounds of 16 descriptors
        loopi 24, push_end
        txpush v2, v4 | vxor.32 v2, v2, v21
push_end: vadd.32 v4, v4, v6

; Release through frame 15 only
        vand.32 v9, v1, v22
        vor.32 v9, v9, v23
        txpush v9, v30, m1
        halt
