; Ordering with program accesses: older stores reach a block and a table
; write, an older load of a destination gets the old value, and younger
; stores to the unread source of a write wait for the DMA to read it
;! mem_profile slow
;! data 0x0 0x8000 random
;! data 0x10000 0x1000 random
;! check 0x0 0x8000
;! check 0x10000 0x1000
;! host 0x600000000 0x1000 random
        li r3, 0x6
        li r2, 0x100000
        li r20, 0x11223344
        li r21, 0x55667788
; older stores, then a write of their bytes in the next bundle
        sw r20, 0x100(r0)
        sb r21, 0x105(r0)
        vld v1, 0x200(r0)
        vst v1, 0x13f(r0)
        li r4, 0x100
        li r5, 0x100
        dmwr t0, r2, r4, r5
; a long write, then younger stores to its end and to its start
        li r6, 0x200000
        li r7, 0x7000
        dmwr t1, r6, r0, r7
        li r24, 0x6f00
        sw r20, 0x6ffc(r0)
        vst v1, 0(r24)
        sw r21, 0x0(r0)
        sh r21, 0x3002(r0)
; an older load and gather of a destination, then the read into it
        li r9, 0x10040
        lw r8, 0(r9)
        viota.32 v2
        vslli.32 v3, v2, 2
        vldg v4, r9, v3
        li r10, 0x10040
        li r11, 0x80
        li r12, 0x0
        dmrd t2, r12, r10, r11
; a table write whose lane sources are stored to right after it
        vslli.32 v5, v2, 8
        li r13, 0x7000
        vbcst.32 v6, r13
        vadd.32 v6, v6, v5
        li r14, 0x300000
        sw r21, 0x7104(r0)
        dmtwr t3, r14, v5, v6
        vst v1, 0xf00(r13)
        sw r20, 0x7010(r0)
        dmwait r15, t0
        dmwait r16, t1
        dmwait r17, t2
        dmwait r18, t3
; after the wait the destination holds the new bytes
        lw r19, 0(r9)
; a read back of the host bytes the first write sent
        li r22, 0x10800
        dmrd t4, r2, r22, r5
        dmwait r23, t4
        vld v7, 0(r22)
        vld v8, 0x40(r22)
        halt
