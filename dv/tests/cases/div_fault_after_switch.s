; A fault in the first bundle of a second path keeps its own PC, with the switch already taken
;! expect fault MISALIGNED 1
;! resume 200
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        li r1, 0x00FF
        msetl m1, r1
        vld v1, 0(r0)
outer:  dbany m1, then
        lw r3, 2(r4) | vaddi.32 v1, v1, 4
        jmp join
then:   vaddi.32 v1, v1, 2
join:   exget r6
        vst v1, 0(r4)
        halt
        .org 200
        exget r7 | vaddi.32 v1, v1, 9
        dpop
        exget r8
        vst v1, 64(r4)
        halt
