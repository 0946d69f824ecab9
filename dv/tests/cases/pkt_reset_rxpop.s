; rxpop as the first bundle after a core reset, then the two frames echoed
; whole and released; the first rxpop may already find one or both frames,
; which it places in lanes 0 and 1
;! frame 200 meta=0x0123456789ABCDE0
;! frame 90 meta=0x0FEDCBA987654320
        rxpop v1
        li r1, 0x1
        msetl m1, r1
        li r2, 0x2
        msetl m2, r2
        li r3, 0x03FFFFFF
        vbcst.32 v20, r3
        li r4, 0x28000000
        vbcst.32 v21, r4
        vbcst.32 v5, r0
        li r9, 2
; send what the first rxpop took
        vext r5, v1, 0
        beq r5, r0, next
        vand.32 v4, v1, v20, m1
        vor.32 v4, v4, v21, m1
        txpush v4, v5, m1
        addi r9, r9, -1
        vext r6, v1, 1
        beq r6, r0, next
        vand.32 v4, v1, v20, m2
        vor.32 v4, v4, v21, m2
        txpush v4, v5, m2
        addi r9, r9, -1
; then pop and send the rest one at a time
next:   beq r9, r0, done
        rxpop v1, m1
        vext r5, v1, 0
        beq r5, r0, next
        vand.32 v4, v1, v20, m1
        vor.32 v4, v4, v21, m1
        txpush v4, v5, m1
        addi r9, r9, -1
        beq r0, r0, next
done:   halt
