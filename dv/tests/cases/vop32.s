; Vector functions, immediates and compares on 32-bit elements
;! data 0x0 512 random

        vld v1, 0(r0)
        vld v2, 64(r0)
        vld v3, 128(r0)
        vld v4, 192(r0)
        vld v20, 256(r0)
; masks from the data and a partial EXEC
        vcmp.ltu.32 m1, v1, v2
        vcmp.lt.32 m2, v3, v4
; equal elements for eq, le and leu
        vsel v5, v1, v2, m1
        vcmp.eq.32 m3, v5, v1
        vadd.32 v10, v1, v2
        vadd.32 v10, v3, v4, m1
        vaddi.32 v11, v1, 3
        vaddi.32 v11, v2, 31, m2
        vsub.32 v12, v1, v2
        vsub.32 v12, v3, v4, m1
        vsubi.32 v13, v1, 10
        vsubi.32 v13, v2, 31, m2
        vand.32 v14, v1, v2
        vand.32 v14, v3, v4, m1
        vandi.32 v15, v1, 17
        vandi.32 v15, v2, 31, m2
        vor.32 v16, v1, v2
        vor.32 v16, v3, v4, m1
        vori.32 v17, v1, 24
        vori.32 v17, v2, 31, m2
        vxor.32 v10, v1, v2
        vxor.32 v10, v3, v4, m1
        vxori.32 v11, v1, 31
        vxori.32 v11, v2, 31, m2
        vandn.32 v12, v1, v2
        vandn.32 v12, v3, v4, m1
        vandni.32 v13, v1, 6
        vandni.32 v13, v2, 31, m2
        vsll.32 v14, v1, v2
        vsll.32 v14, v3, v4, m1
        vslli.32 v15, v1, 13
        vslli.32 v15, v2, 31, m2
        vsrl.32 v16, v1, v2
        vsrl.32 v16, v3, v4, m1
        vsrli.32 v17, v1, 20
        vsrli.32 v17, v2, 31, m2
        vsra.32 v10, v1, v2
        vsra.32 v10, v3, v4, m1
        vsrai.32 v11, v1, 27
        vsrai.32 v11, v2, 31, m2
        vmin.32 v12, v1, v2
        vmin.32 v12, v3, v4, m1
        vmini.32 v13, v1, 2
        vmini.32 v13, v2, 31, m2
        vmax.32 v14, v1, v2
        vmax.32 v14, v3, v4, m1
        vmaxi.32 v15, v1, 9
        vmaxi.32 v15, v2, 31, m2
        vminu.32 v16, v1, v2
        vminu.32 v16, v3, v4, m1
        vminui.32 v17, v1, 16
        vminui.32 v17, v2, 31, m2
        vmaxu.32 v10, v1, v2
        vmaxu.32 v10, v3, v4, m1
        vmaxui.32 v11, v1, 23
        vmaxui.32 v11, v2, 31, m2
; compares, unmasked and masked, into every mask register
        vcmp.eq.32 m1, v1, v5
        vcmp.eq.32 m1, v3, v4, m3
        vcmp.ne.32 m2, v1, v5
        vcmp.ne.32 m2, v3, v4, m4
        vcmp.lt.32 m3, v1, v5
        vcmp.lt.32 m3, v3, v4, m5
        vcmp.le.32 m4, v1, v5
        vcmp.le.32 m4, v3, v4, m6
        vcmp.ltu.32 m5, v1, v5
        vcmp.ltu.32 m5, v3, v4, m7
        vcmp.leu.32 m6, v1, v5
        vcmp.leu.32 m6, v3, v4, m1
; under a partial EXEC
        li r1, 0x5A3C
        exsetr r1
        vadd.32 v20, v1, v2, m1
        vsub.32 v21, v1, v2, m2
        vand.32 v22, v1, v2, m3
        vor.32 v23, v1, v2, m1
        vxor.32 v20, v1, v2, m2
        vandn.32 v21, v1, v2, m3
        vsll.32 v22, v1, v2, m1
        vsrl.32 v23, v1, v2, m2
        vsra.32 v20, v1, v2, m3
        vmin.32 v21, v1, v2, m1
        vmax.32 v22, v1, v2, m2
        vminu.32 v23, v1, v2, m3
        vmaxu.32 v20, v1, v2, m1
        vcmp.le.32 m4, v1, v2, m2
        vcmp.ne.32 m0, v1, v2
        li r2, 0xFFFF
        exsetr r2
        halt
