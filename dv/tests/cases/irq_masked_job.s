; Stops on a breakpoint while malformed jobs complete with every interrupt
; enable off, then halts
;! irq_masked 5
;! bp 0 3
        li r1, 1
        li r2, 2
        add r3, r1, r2
        sub r4, r3, r1
        halt
