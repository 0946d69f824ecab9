; Gathers and scatters: random lanes, all 16 lanes in one bank, duplicate words, misses by mask
;! data 0x0 4096 random
;! data 0x2000 4096 zero
;! check 0x2000 4096
        viota.32 v1
        vaddi.32 v2, v1, 0
        vslli.32 v2, v2, 6
        vslli.32 v3, v1, 2
        vld v4, 0(r0)
        vandi.32 v5, v4, 31
        vslli.32 v5, v5, 2
        vcmp.ltu.32 m1, v4, v1
        vbcst.32 v12, r0
        li r1, 0x100
; all lanes in one bank: lane i at 64 i
        vldg v10, r1, v2
        vldg v11, r0, v3
        vldg v12, r1, v5, m1
; duplicate words: every lane reads the same word
        vbcst.32 v6, r0
        vldg v13, r1, v6
        vsub.32 v7, v6, v6
        vandi.32 v8, v1, 3
        vslli.32 v8, v8, 2
        vldg v14, r0, v8
; scatters, with lanes writing the same word so the highest lane wins
        li r2, 0x2000
        vsts v10, r2, v3
        li r3, 0x2100
        vsts v11, r3, v2
        li r4, 0x2800
        vsts v12, r4, v8
        li r5, 0x2900
        vsts v13, r5, v6, m1
        vsts v4, r5, v5, m1
; a partial EXEC, and a gather right after a scatter to the same words
        li r6, 0x3C3C
        exsetr r6
        vldg v15, r2, v3
        vsts v15, r3, v3
        vldg v16, r3, v3
        exsetr r0
        vldg v17, r2, v3
        li r7, 0xFFFF
        exsetr r7
        vldg v18, r2, v3
        halt
