; RANGE for one active table lane whose entry passes DMEM_BYTES, with
; masked-off lanes far beyond it
;! data 0x3f000 0x1000 random
;! host 0x300000000 0x1000 zero
;! expect fault RANGE 1
        viota.32 v1
        vslli.32 v2, v1, 6
        li r6, 0x3f000
        vbcst.32 v3, r6
        vadd.32 v3, v3, v2
        li r7, 0x3ffc1
        li r8, 0x8000
        msetl m1, r8
        vbcst.32 v3, r7, m1
        li r9, 0x7fff
        msetl m2, r9
        li r2, 0x0
        li r3, 0x3
        dmtwr t4, r2, v2, v3
        halt
