; COMMAND for one active table lane that passes the top of the host space,
; after a command whose only such lane is masked off; a lane off in the
; faulting command passes the top too
;! data 0x10000 0x800 zero
;! check 0x10000 0x800
;! expect fault COMMAND 1
        viota.32 v1
        vslli.32 v2, v1, 6
        li r2, 0xfffffb00
        li r3, 0xffffffff
        li r6, 0x10000
        vbcst.32 v3, r6
        vadd.32 v3, v3, v2
        li r8, 0xffffffff
        vbcst.32 v4, r8
        li r9, 0xc080
        msetl m2, r9
        vsel v2, v4, v2, m2
        li r10, 0x3f7f
        msetl m4, r10
        dmtrd t1, r2, v2, v3, m4
        dmwait r11, t1
        li r10, 0x3fff
        msetl m3, r10
        dmtrd t2, r2, v2, v3, m3
        halt
