; RANGE for a block that ends one byte past DMEM_BYTES after one that ends on it
;! data 0x3ff00 0x100 zero
;! check 0x3ff00 0x100
;! host 0x200000000 0x200 random
;! expect fault RANGE 1
        li r2, 0x0
        li r3, 0x2
        li r4, 0x3ff01
        li r5, 0xff
        dmrd t0, r2, r4, r5
        dmwait r6, t0
        li r5, 0x100
        dmrd t1, r2, r4, r5
        halt
