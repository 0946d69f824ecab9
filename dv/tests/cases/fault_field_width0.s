; Field extract of width 0, with work in flight in the other slots
;! expect fault ILLEGAL 1
;! data 0x0 8192 random
;! data 0x3000 1024 zero
;! check 0x0 8192
;! check 0x3000 1024
;! resume 200
        li r1, 0x100
        li r2, 4000
        li r3, 0x3000
        vld v1, 0(r0)
        viota.32 v2
        vslli.32 v2, v2, 6
        vbcst.32 v9, r3
        vadd.32 v9, v9, v2
        vldg v6, r1, v2 | vadd.32 v5, v1, v1
        vins v1, v9, 4, 12
        .raw 0, 0x34e90000, 0x05410880, 0  ; vxtr v7, v9, 0, 0 | vadd.32 v10, v1, v1
        halt
        .org 200
        vxtr v10, v9, 4, 12
        vins v5, v9, 100, 7
        halt
