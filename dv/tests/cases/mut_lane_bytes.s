; Uniform and divergent mask branches on lane masks whose four bytes are
; partly set: in pass k lane i holds the byte pattern (i + k) mod 16, so every
; lane meets every pattern, under all lanes, a rotating EXEC and one lane
;! expect halt
        li r1, 15
        vbcst.32 v20, r1
        li r2, 0x08040201
        vbcst.32 v21, r2
        vbcst.32 v22, r0
        viota.32 v1
        vbcst.32 v10, r0
        vbcst.32 v11, r0
        vbcst.32 v12, r0
        vbcst.32 v13, r0
        li r3, 0
        li r4, 16
        li r8, 0xFFFF
        li r9, 0xA5C3
        li r10, 0
        li r11, 1

; build m1 with lane i holding bit b of (i + k) mod 16 in its byte b
pass:   vbcst.32 v2, r3
        vadd.32 v2, v1, v2
        vand.32 v2, v2, v20
        vslli.32 v3, v2, 8
        vor.32 v3, v3, v2
        vslli.32 v4, v3, 16
        vor.32 v3, v3, v4
        vand.32 v3, v3, v21
        vcmp.ne.8 m1, v3, v22
        mgetl r12, m1

; store this pass's three EXEC values: all lanes, the rotating pattern, lane k alone
        sw r8, 0x100(r0)
        sw r9, 0x104(r0)
        sw r11, 0x108(r0)
        li r18, 0x100
        li r19, 0x10C
mode:   lw r13, 0(r18)
        exsetr r13
        dball m1, t1
        vaddi.32 v11, v11, 1
        exget r13
        add r10, r10, r13
        jmp j1
t1:     vaddi.32 v10, v10, 1
        exget r13
        xor r10, r10, r13
j1:     dbany.t m1, t2
        vaddi.32 v13, v13, 1
        exget r13
        add r10, r10, r13
        jmp j2
t2:     vaddi.32 v12, v12, 1
        exget r13
        xor r10, r10, r13
j2:     ball m1, b1
        addi r14, r14, 1
b1:     bany.t m1, b2
        addi r15, r15, 1
b2:     addi r18, r18, 4
        bne r18, r19, mode

; rotate the EXEC pattern and the single lane, next pass
        exsetr r8
        slli r16, r9, 1
        srli r17, r9, 15
        or r9, r16, r17
        and r9, r9, r8
        slli r11, r11, 1
        addi r3, r3, 1
        bne r3, r4, pass

; collect the per-lane counts
        vext r20, v10, 0
        vext r21, v11, 5
        vext r22, v12, 10
        vext r23, v13, 15
        halt
