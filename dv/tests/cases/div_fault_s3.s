; A fault in slot 3 of a divergent branch's bundle, beside a store and a vector write
;! expect fault COMMAND 3
;! resume 200
;! data 0x0 256 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        li r1, 0x00FF
        li r5, 0x10000
        msetl m1, r1
        vld v1, 0(r0)
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
split:  dbany m1, then | vst v1, 0(r4) | vaddi.32 v1, v1, 3 | ccrc r6, r0, r5, ctx0
        vaddi.32 v1, v1, 5
then:   vst v1, 64(r4)
        halt
        .org 200
        exget r7 | vaddi.32 v1, v1, 9
        vst v1, 128(r4)
        halt
