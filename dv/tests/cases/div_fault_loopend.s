; A divergent branch in the bundle at an active loop's end is ILLEGAL
;! expect fault ILLEGAL 0
;! data 0x0 256 random
        li r1, 0x00FF
        msetl m1, r1
        loopi 3, last
        addi r2, r2, 1
last:   dbany m1, away, away
away:   halt
