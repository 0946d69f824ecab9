; A CRC right behind a cctx that changes its context's width between 32 and 64 bits
;! data 0x0 1024 random
;! data 0x2000 64 zero
;! check 0x2000 64
        crcctx ctx1, 64, 0xAD93D23594C93659, 0xFFFFFFFFFFFFFFFF, 0xFFFFFFFFFFFFFFFF, 1, r20, r21
        crcctx ctx2, 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0x100
        li r2, 0x2000
        li r6, 200
        li r8, 0x140
        li r9, 0x120
        li r5, 0x5555
        li r13, 0x3333
; narrow a CRC-64 context, then widen it again right before a CRC whose high word is read at once
        cctx ctx1, 0, r9, r0
        cctx ctx1, 0, r8, r0
        ccrc r4, r1, r6, ctx1
        add r10, r5, r0
        sw r10, 0(r2)
        sw r4, 4(r2)
; widen a CRC-32 context, then narrow it again right before a CRC that writes one register
        cctx ctx2, 0, r8, r0
        cctx ctx2, 0, r9, r0
        ccrc r12, r1, r6, ctx2
        add r14, r13, r0
        sw r12, 8(r2)
        sw r14, 12(r2)
        halt
