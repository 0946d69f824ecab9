; SLVERR and DECERR responses: status bits per command, the rest of the
; command still performed, failed read beats leave data memory unchanged,
; the DMA-error interrupt cause and no core fault
;! data 0x0 0x1000 random
;! data 0x10000 0x2000 random
;! check 0x10000 0x2000
;! host 0x100000000 0x2000 random
;! mem_error 0x100000100 0x40 slverr read
;! mem_error 0x100000801 0x3ff decerr read
;! mem_error 0x200000400 0x10 slverr write
;! mem_error 0x200001000 0x400 decerr write
        li r3, 0x1
        li r17, 0x2
; read with one SLVERR beat, one DECERR 1 KB range, both, and none
        li r2, 0x0
        li r4, 0x10001
        li r5, 0x200
        dmrd t0, r2, r4, r5
        li r2, 0x700
        li r7, 0x10400
        li r8, 0x300
        dmrd t1, r2, r7, r8
        li r2, 0xc0
        li r11, 0x10800
        li r12, 0x800
        dmrd t2, r2, r11, r12
        li r2, 0x1400
        li r14, 0x11000
        li r15, 0x123
        dmrd t3, r2, r14, r15
; writes into a SLVERR block and across the DECERR block
        li r16, 0x3f0
        li r18, 0x120
        dmwr t4, r16, r0, r18
        li r16, 0xf00
        li r19, 0x300
        dmwr t5, r16, r0, r19
; a table read with lane 3 on the SLVERR beat
        viota.32 v1
        vslli.32 v2, v1, 6
        li r27, 0x1005
        vbcst.32 v6, r27
        vadd.32 v2, v2, v6
        li r20, 0x100
        li r21, 0x8
        msetl m1, r21
        mnot m1, m1
        vbcst.32 v3, r20
        vsel v2, v2, v3, m1
        vslli.32 v4, v1, 6
        li r22, 0x11400
        vbcst.32 v5, r22
        vadd.32 v4, v4, v5
        li r2, 0x0
        dmtrd t6, r2, v2, v4
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
; a tag reused by a clean command returns to status 0
        li r2, 0x1800
        li r25, 0x11800
        li r26, 0x40
        dmrd t0, r2, r25, r26
        dmwait r17, t0
; statuses as the specification gives them, else a reserved opcode faults
        li r30, 1
        bne r10, r30, wrong
        li r30, 2
        bne r11, r30, wrong
        li r30, 3
        bne r12, r30, wrong
        bne r13, r0, wrong
        li r30, 1
        bne r14, r30, wrong
        li r30, 2
        bne r15, r30, wrong
        li r30, 1
        bne r16, r30, wrong
        bne r17, r0, wrong
        halt
wrong:  .raw 0, 0x74000000, 0, 0
