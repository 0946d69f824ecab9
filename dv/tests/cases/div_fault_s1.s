; A fault in slot 1 of a divergent branch's bundle leaves the stack and EXEC unchanged
;! expect fault MISALIGNED 1
;! resume 200
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        li r1, 0x00FF
        li r2, 0x0F0F
        msetl m1, r1
        msetl m2, r2
        vld v1, 0(r0)
outer:  dbany m1, then
        vaddi.32 v1, v1, 1
        jmp join
then:   dball m2, inner | lw r3, 2(r4) | vaddi.32 v1, v1, 3
        vaddi.32 v1, v1, 5
        jmp join
inner:  vaddi.32 v1, v1, 7
join:   vst v1, 0(r4)
        halt
        .org 200
        exget r7 | vaddi.32 v1, v1, 9
        vst v1, 64(r4)
        halt
