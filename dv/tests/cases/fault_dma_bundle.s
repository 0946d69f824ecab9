; An illegal slot-0 syllable beside a block write faults the bundle, and the
; write sends nothing to host memory
;! data 0x0 0x100 random
;! host 0x400000000 0x100 zero
;! expect fault ILLEGAL 0
        li r2, 0x0
        li r3, 0x4
        li r6, 0x40
        .raw 0xfc000000, 0x64020180, 0, 0
        halt
