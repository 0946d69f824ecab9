; dpop restores the pushed mask and drops the second path; a dpop of an empty stack faults
;! expect fault STACK 0
;! resume 200
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        li r1, 0x3C3C
        msetl m1, r1
        vld v1, 0(r0)
        vxor.32 v10, v10, v10
split:  dbany m1, then
        vaddi.32 v10, v10, 1
        jmp join
then:   vaddi.32 v10, v10, 2 | exget r5
        dpop
        exget r6 | vaddi.32 v10, v10, 4
join:   vaddi.32 v10, v10, 8
        vst v10, 0(r4)
        dpop | vadd.32 v10, v10, v1 | sw r1, 64(r4)
        halt
        .org 200
        exget r7
        vst v10, 128(r4)
        halt
