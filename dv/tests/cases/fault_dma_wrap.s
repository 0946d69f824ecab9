; COMMAND for a block that passes the top of the 64-bit host space by one byte
;! data 0x0 0x200 random
;! expect fault COMMAND 1
        li r2, 0xffffff00
        li r3, 0xffffffff
        li r5, 257
        dmwr t3, r2, r0, r5
        halt
