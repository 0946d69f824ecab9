; Field insert of width 33 beside a slot-0 write, so that the bundle changes nothing
;! expect fault ILLEGAL 1
;! data 0x0 4096 random
;! data 0x3000 256 random
;! check 0x3000 256
;! resume 200
        li r3, 0x3000
        viota.32 v2
        vslli.32 v2, v2, 4
        vbcst.32 v9, r3
        vadd.32 v9, v9, v2
        vld v1, 0(r0)
        .raw 0x08420001, 0x38291080, 0, 0  ; addi r2, r2, 1 | vins v1, v9, 0, 33
        halt
        .org 200
        vins v1, v9, 3, 32
        halt
