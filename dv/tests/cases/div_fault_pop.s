; A fault in slot 3 beside dpop leaves the entry on the stack and EXEC unchanged
;! expect fault COMMAND 3
;! resume 200
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        li r1, 0x0FF0
        li r5, 0x10000
        msetl m1, r1
        vld v1, 0(r0)
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
outer:  dbany m1, then
        vaddi.32 v1, v1, 4
        jmp join
then:   vaddi.32 v1, v1, 2
        dpop | csum r6, r0, r5, r0
join:   exget r6
        vst v1, 0(r4)
        halt
        .org 200
        exget r7 | vaddi.32 v1, v1, 1
        dpop
        exget r8
        vst v1, 64(r4)
        halt
