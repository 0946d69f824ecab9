; A block read with a SLVERR beat raises the DMA error cause with every
; interrupt enable off, then the program stops on a breakpoint before the halt
;! irq_masked 4
;! bp 0 6
;! data 0x10000 0x200 random
;! check 0x10000 0x200
;! host 0x100000000 0x1000 random
;! mem_error 0x100000100 0x40 slverr read
        li r2, 0x0
        li r3, 0x1
        li r4, 0x10000
        li r5, 0x200
        dmrd t0, r2, r4, r5
        dmwait r6, t0
        halt
