; Rings the host doorbell with every interrupt enable off, then stops on a
; breakpoint before the halt
;! irq_masked 0
;! bp 0 6
        li r1, 5
        dbset r1
        nop
        nop
        nop
        nop
        halt
