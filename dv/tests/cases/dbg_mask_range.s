; Sets masks m1 to m7 to distinct values and halts, so that a refused debug
; write of a mask index above 7 that reached one of them would show
        li r1, 0x5a3c
        msetl m1, r1
        li r2, 0xa5c3
        msetl m2, r2
        li r3, 0x0ff0
        msetl m3, r3
        li r4, 0xf00f
        msetl m4, r4
        li r5, 0x3333
        msetl m5, r5
        li r6, 0xcccc
        msetl m6, r6
        li r7, 0x8001
        msetl m7, r7
        halt
