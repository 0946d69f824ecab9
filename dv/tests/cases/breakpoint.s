; Two breakpoints inside a loop, taken several times and then disabled
;! scenario breakpoint
;! data 0x0 256 random
;! bp 0 4
;! bp 1 6
;! bp_hits 5
        li r1, 0x10
        li r2, 0
        vbcst.32 v1, r2
        loopi 6, body_end
        lw r3, 0(r1)
        add r2, r2, r3
        addi r1, r1, 4
body_end: vaddi.32 v1, v1, 1
        halt
