; DR-12: per-lane header walk with a divergent back edge, trip counts 1 to 16, one stack entry
;! scenario breakpoint
;! bp 0 6
;! bp_hits 16
;! max_depth 1
;! data 0x0 4096 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        viota.32 v2
        vaddi.32 v2, v2, 1
        vslli.32 v5, v2, 6
        vxor.32 v1, v1, v1
        vxor.32 v4, v4, v4
; every lane walks its own header chain, one word per step
walk:   vldg v3, r0, v5 | addi r10, r10, 1
        vadd.32 v4, v4, v3
        vaddi.32 v1, v1, 1
        vcmp.ltu.32 m1, v1, v2
        vaddi.32 v5, v5, 4
back:   dball.t m1, walk
        exget r6
        vst v1, 0(r4)
        vst v4, 64(r4)
        vst v5, 128(r4)
        halt
