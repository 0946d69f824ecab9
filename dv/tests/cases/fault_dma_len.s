; COMMAND for a block length of 65,536, which also passes DMEM_BYTES
;! data 0x30000 0x100 zero
;! check 0x30000 0x100
;! expect fault COMMAND 1
        li r2, 0x0
        li r3, 0x1
        li r4, 0x30000
        li r5, 0x10000
        dmrd t0, r2, r4, r5
        halt
