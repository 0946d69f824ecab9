; Table reads and writes: 16 lanes in one host page, in 16 pages, crossing
; 4 KB boundaries, masked lanes under mk and EXEC, and no active lane
;! data 0x0 0x4000 random
;! data 0x10000 0x2800 zero
;! check 0x0 0x4000
;! check 0x10000 0x2800
;! host 0x840000000 0x1000 random
;! host 0x900000000 0x11000 random
        viota.32 v1
        li r3, 0x8
        li r2, 0x40000005
        li r20, 0x10000
        li r21, 0x800
        vbcst.32 v30, r20
        vbcst.32 v31, r21
; lane offsets: v2 in one page, v3 in 16 pages, v4 in 16 pages across the page end
        vslli.32 v2, v1, 8
        vaddi.32 v2, v2, 3
        vslli.32 v3, v1, 12
        vslli.32 v5, v1, 3
        vadd.32 v3, v3, v5
        vslli.32 v4, v1, 12
        vslli.32 v5, v1, 2
        vadd.32 v4, v4, v5
        li r22, 4040
        vbcst.32 v6, r22
        vadd.32 v4, v4, v6
; data memory lanes 128 bytes apart from 0x10001
        vslli.32 v7, v1, 7
        vaddi.32 v7, v7, 1
        vadd.32 v7, v7, v30
; one page
        dmtrd t0, r2, v2, v7
; 16 pages, then across the page ends, from H = 0x9_0000_0000
        li r4, 0x0
        li r5, 0x9
        vadd.32 v8, v7, v31
        dmtrd t1, r4, v3, v8
        vadd.32 v9, v8, v31
        dmtrd t2, r4, v4, v9
; lanes off by mk, and lanes off by EXEC, with far addresses that are not checked
        li r6, 0xa5a5
        msetl m1, r6
        vadd.32 v10, v9, v31
        li r7, 0x5a5a
        msetl m2, r7
        mnot m3, m1
        li r8, 0xfffffff0
        vbcst.32 v11, r8, m3
        vsel v12, v10, v11, m1
        dmtrd t3, r2, v2, v12, m1
        li r9, 0x0ff0
        exsetr r9
        vadd.32 v13, v10, v31
        dmtrd t4, r2, v3, v13
        li r10, 0xffff
        exsetr r10
; no active lane completes without a transfer
        msetl m4, r0
        dmtrd t5, r2, v2, v11, m4
; table writes from data memory 0x100 + 200 i + 1 to fresh host pages
        vslli.32 v14, v1, 7
        vslli.32 v15, v1, 6
        vadd.32 v14, v14, v15
        vslli.32 v15, v1, 3
        vadd.32 v14, v14, v15
        li r11, 0x101
        vbcst.32 v15, r11
        vadd.32 v14, v14, v15
        li r12, 0x11
        li r13, 0xa
        dmtwr t6, r12, v2, v14
        li r14, 0x0
        li r15, 0xb
        dmtwr t7, r14, v4, v14, m2
        dmwait r20, t0
        dmwait r21, t1
        dmwait r22, t2
        dmwait r23, t3
        dmwait r24, t4
        dmwait r25, t5
        dmwait r26, t6
        dmwait r27, t7
        li r16, 0x10001
        vld v20, 0(r16)
        halt
