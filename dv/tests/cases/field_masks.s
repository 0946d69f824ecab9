; Field extract and insert under partial masks and EXEC, with overlapping lanes and masked-off lanes beyond the memory
;! data 0x1000 512 random
;! data 0x2000 1024 random
;! check 0x2000 1024
        li r1, 0x1000
        li r2, 0x2000
        lui r3, 0x8000
        viota.32 v1
        vbcst.32 v2, r2
        vbcst.32 v20, r3
        vld v3, 0(r1)
        vld v4, 64(r1)
        vld v5, 128(r1)
        vld v8, 192(r1)
        vld v9, 256(r1)
        vld v10, 320(r1)
        vld v11, 384(r1)
        vcmp.ltu.32 m1, v3, v4
        vcmp.ltu.32 m2, v4, v5
; all 16 lanes on one field: lane 15 wins, then a random subset
        vins v3, v2, 3, 13
        vxtr v8, v2, 0, 24
        vins v4, v2, 20, 17, m1
        vxtr v9, v2, 16, 24, m2
; four lanes on each base, fields overlapping their neighbours' bytes
        vsrli.32 v6, v1, 2
        vadd.32 v6, v6, v2
        vaddi.32 v6, v6, 16
        vins v3, v6, 5, 11
        vins v4, v6, 13, 27, m1
        vxtr v10, v6, 0, 32
; masked-off lanes hold addresses far beyond the memory
        vslli.32 v7, v1, 5
        vadd.32 v7, v7, v2
        vaddi.32 v7, v7, 20
        vsel v7, v7, v20, m1
        vxtr v11, v7, 0, 32, m1
        vins v5, v7, 7, 25, m1
; partial EXEC, then EXEC from a mask with the far lanes off
        li r4, 0x5A3C
        exsetr r4
        vxtr v8, v6, 17, 19
        vins v4, v6, 40, 32
        vins v5, v2, 64, 12
        exset m1
        vxtr v12, v7, 9, 31
        vins v3, v7, 100, 3
        vxtr v13, v7, 96, 8, m2
        li r5, 0
        exsetr r5
        vins v5, v20, 0, 32
        vxtr v13, v20, 0, 32
        li r6, 0xFFFF
        exsetr r6
        vxtr v14, v2, 64, 32
        vxtr v15, v6, 8, 32
        halt
