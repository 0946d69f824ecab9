; An if-else joining at the end of a hardware loop of 25 rounds, then a store
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        li r1, 0x5AA5
        msetl m3, r1
        vld v4, 0(r0)
        loopi 25, rounds
split:  dbany m3, then
        vaddi.32 v4, v4, 1 | addi r10, r10, 1
        jmp rounds
then:   vaddi.32 v4, v4, 2 | addi r11, r11, 1
rounds: addi r5, r5, 1
        exget r6
        vst v4, 0(r4)
        halt
