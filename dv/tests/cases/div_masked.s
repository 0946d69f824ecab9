; Lanes that are off in EXEC or the syllable mask change no register byte, memory byte or command
;! data 0x0 1024 random
;! data 0x2000 1024 random
;! check 0x2000 1024
        li r4, 0x2000
        li r1, 0x1249
        li r2, 0x00FF
        msetl m1, r1
        msetl m2, r2
        vld v1, 0(r0)
        vld v2, 64(r0)
        vld v3, 128(r0)
        vld v4, 192(r0)
        viota.32 v5
        vslli.32 v5, v5, 4
        vcmp.ltu.8 m3, v1, v2
; every register a path reads or partly writes holds a known value
        vld v6, 256(r0)
        vld v7, 320(r0)
        vld v8, 384(r0)
        vld v9, 448(r0)
        vld v11, 512(r0)
        vld v12, 576(r0)
        vld v13, 640(r0)
        vld v14, 704(r0)
        vld v15, 768(r0)
        mor m4, m1, m2
        mor m5, m2, m3
        mor m6, m3, m1
        crcctx ctx1, 16, 0x1021, 0xFFFF, 0, 0, r20, r21
split:  dbany m1, then
        vst v1, 0(r4), m3 | vadd.8 v6, v1, v2, m3
        vsts v2, r4, v5, m2 | vsel v7, v1, v2, m3
        vldg v8, r4, v5, m3 | vcomp.16 v9, v1, m2
        vcmp.ltu.16 m4, v1, v3, m2 | vcupd v11, v1, m2
        msetl m5, r1 | vld v12, 256(r4)
        mand m6, m3, m1
        vfshi v13, v1, v2, 5, m3
        exsetr r2
        vst v3, 320(r4) | vbcst.32 v14, r1
        jmp join
then:   vst v2, 64(r4), m2 | vsub.16 v6, v3, v4, m2
        vsts v4, r4, v5 | vshuf.8 v7, v1, v5
        vldg v8, r4, v5 | vext r5, v8, 3
        vcmp.eq.32 m4, v1, v1 | vcupd v11, v2
        msetl m5, r2 | vld v12, 384(r4), m3
        mor m6, m3, m2
        vfsh v13, v2, v1, r1, m0
        ccrc r6, r4, r2, ctx1 | viota.8 v15, m3
        exsetr r0
        vst v3, 448(r4) | vbcst.8 v14, r2
join:   exget r7 | vst v6, 512(r4)
        vst v7, 576(r4)
        vst v8, 640(r4)
        vst v9, 704(r4)
        vst v11, 768(r4)
        vst v12, 832(r4)
        vst v13, 896(r4)
        vst v14, 960(r4)
        mgetl r8, m4
        mgetl r9, m5
        mgetl r10, m6
        halt
