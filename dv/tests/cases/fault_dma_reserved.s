; Slot-1 opcodes 0x1D to 0x1F raise ILLEGAL
;! expect fault ILLEGAL 1
        li r2, 0x1
        .raw 0, 0x7c000000, 0, 0
        halt
