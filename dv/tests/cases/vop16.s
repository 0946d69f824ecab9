; Vector functions, immediates and compares on 16-bit elements
;! data 0x0 512 random

        vld v1, 0(r0)
        vld v2, 64(r0)
        vld v3, 128(r0)
        vld v4, 192(r0)
        vld v20, 256(r0)
; masks from the data and a partial EXEC
        vcmp.ltu.16 m1, v1, v2
        vcmp.lt.16 m2, v3, v4
; equal elements for eq, le and leu
        vsel v5, v1, v2, m1
        vcmp.eq.16 m3, v5, v1
        vadd.16 v10, v1, v2
        vadd.16 v10, v3, v4, m1
        vaddi.16 v11, v1, 3
        vaddi.16 v11, v2, 31, m2
        vsub.16 v12, v1, v2
        vsub.16 v12, v3, v4, m1
        vsubi.16 v13, v1, 10
        vsubi.16 v13, v2, 31, m2
        vand.16 v14, v1, v2
        vand.16 v14, v3, v4, m1
        vandi.16 v15, v1, 17
        vandi.16 v15, v2, 31, m2
        vor.16 v16, v1, v2
        vor.16 v16, v3, v4, m1
        vori.16 v17, v1, 24
        vori.16 v17, v2, 31, m2
        vxor.16 v10, v1, v2
        vxor.16 v10, v3, v4, m1
        vxori.16 v11, v1, 31
        vxori.16 v11, v2, 31, m2
        vandn.16 v12, v1, v2
        vandn.16 v12, v3, v4, m1
        vandni.16 v13, v1, 6
        vandni.16 v13, v2, 31, m2
        vsll.16 v14, v1, v2
        vsll.16 v14, v3, v4, m1
        vslli.16 v15, v1, 13
        vslli.16 v15, v2, 31, m2
        vsrl.16 v16, v1, v2
        vsrl.16 v16, v3, v4, m1
        vsrli.16 v17, v1, 20
        vsrli.16 v17, v2, 31, m2
        vsra.16 v10, v1, v2
        vsra.16 v10, v3, v4, m1
        vsrai.16 v11, v1, 27
        vsrai.16 v11, v2, 31, m2
        vmin.16 v12, v1, v2
        vmin.16 v12, v3, v4, m1
        vmini.16 v13, v1, 2
        vmini.16 v13, v2, 31, m2
        vmax.16 v14, v1, v2
        vmax.16 v14, v3, v4, m1
        vmaxi.16 v15, v1, 9
        vmaxi.16 v15, v2, 31, m2
        vminu.16 v16, v1, v2
        vminu.16 v16, v3, v4, m1
        vminui.16 v17, v1, 16
        vminui.16 v17, v2, 31, m2
        vmaxu.16 v10, v1, v2
        vmaxu.16 v10, v3, v4, m1
        vmaxui.16 v11, v1, 23
        vmaxui.16 v11, v2, 31, m2
; compares, unmasked and masked, into every mask register
        vcmp.eq.16 m1, v1, v5
        vcmp.eq.16 m1, v3, v4, m3
        vcmp.ne.16 m2, v1, v5
        vcmp.ne.16 m2, v3, v4, m4
        vcmp.lt.16 m3, v1, v5
        vcmp.lt.16 m3, v3, v4, m5
        vcmp.le.16 m4, v1, v5
        vcmp.le.16 m4, v3, v4, m6
        vcmp.ltu.16 m5, v1, v5
        vcmp.ltu.16 m5, v3, v4, m7
        vcmp.leu.16 m6, v1, v5
        vcmp.leu.16 m6, v3, v4, m1
; under a partial EXEC
        li r1, 0x5A3C
        exsetr r1
        vadd.16 v20, v1, v2, m1
        vsub.16 v21, v1, v2, m2
        vand.16 v22, v1, v2, m3
        vor.16 v23, v1, v2, m1
        vxor.16 v20, v1, v2, m2
        vandn.16 v21, v1, v2, m3
        vsll.16 v22, v1, v2, m1
        vsrl.16 v23, v1, v2, m2
        vsra.16 v20, v1, v2, m3
        vmin.16 v21, v1, v2, m1
        vmax.16 v22, v1, v2, m2
        vminu.16 v23, v1, v2, m3
        vmaxu.16 v20, v1, v2, m1
        vcmp.le.16 m4, v1, v2, m2
        vcmp.ne.16 m0, v1, v2
        li r2, 0xFFFF
        exsetr r2
        halt
