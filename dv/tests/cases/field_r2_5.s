; Two inserts into one byte in consecutive bundles, and inserts beside younger loads, stores and extracts of their words
;! data 0x1000 256 random
;! data 0x2000 1024 random
;! check 0x2000 1024
        li r1, 0x2000
        li r2, 46
        li r3, 2
        viota.32 v1
        vslli.32 v2, v1, 6
        vbcst.32 v3, r1
        vadd.32 v3, v3, v2
        vbcst.32 v4, r2
        vbcst.32 v5, r3
        vld v6, 0(r1)
        vld v7, 64(r1)
        vld v8, 128(r1)
        vld v9, 192(r1)
        vld v10, 256(r1)
; DSCP then ECN of the traffic-class byte at base + 1 (R2-5), then the byte back
        vins v4, v3, 8, 6
        vins v5, v3, 14, 2
        vxtr v6, v3, 8, 8
; the same pair with the bits in the other order and an extract in between
        vins v5, v3, 22, 2
        vxtr v7, v3, 16, 8
        vins v4, v3, 16, 6
        vxtr v8, v3, 16, 16
; eight one-bit inserts into one byte, back to back
        vins v1, v3, 24, 1
        vins v2, v3, 25, 1
        vins v5, v3, 26, 1
        vins v4, v3, 27, 1
        vins v1, v3, 28, 1
        vins v3, v3, 29, 1
        vins v5, v3, 30, 1
        vins v4, v3, 31, 1
        vxtr v9, v3, 24, 8
; younger scalar and vector loads and a gather of the inserted words
        vins v4, v3, 36, 6
        lbu r4, 4(r1)
        vins v5, v3, 42, 2
        lw r5, 4(r1)
        vins v1, v3, 45, 9
        vld v10, 0(r1)
        vins v2, v3, 59, 21
        vldg v11, r0, v3
; younger stores to the inserted words land after the insert
        vins v4, v3, 88, 8
        sw r2, 8(r1)
        vins v5, v3, 100, 12
        sh r3, 12(r1)
        vins v1, v3, 84, 30
        vst v2, 8(r1)
        vins v4, v3, 92, 3
        vsts v5, r0, v3
; an older store, then an insert into its bytes
        sw r3, 24(r1)
        vins v4, v3, 0, 32
        vst v1, 16(r1)
        vins v5, v3, 70, 17
        vxtr v12, v3, 0, 32
        vxtr v13, v3, 64, 32
        lw r6, 24(r1)
        halt
