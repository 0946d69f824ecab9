; Every field width 1 to 32 at every bit offset 0 to 7, placed so that lane i
; ends i bytes below the top of data memory, written by dv/tests/field/gen_field_end.py.
; Lane 0 ends on the last byte, so the last bit of each field falls on every bit of
; that byte and no access may raise RANGE; a byte offset in the position moves the
; lane bases down by up to three bytes.
;! data 0x3ff80 128 random
;! data 0x0 256 random
;! check 0x3ff80 128
;! expect halt
; lane offsets 0 to -15 and insert data
        viota.32 v30
        vbcst.32 v29, r0
        vsub.32 v30, v29, v30
        vld v28, 0(r0)
        vld v27, 64(r0)
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 8, 1
        vins v27, v3, 8, 1
        vxtr v18, v3, 8, 1
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 17, 1
        vins v28, v3, 17, 1
        vxtr v19, v3, 17, 1
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 26, 1
        vins v27, v3, 26, 1
        vxtr v20, v3, 26, 1
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 3, 1
        vins v28, v3, 3, 1
        vxtr v21, v3, 3, 1
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 12, 1
        vins v27, v3, 12, 1
        vxtr v22, v3, 12, 1
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 21, 1
        vins v28, v3, 21, 1
        vxtr v23, v3, 21, 1
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 30, 1
        vins v27, v3, 30, 1
        vxtr v24, v3, 30, 1
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 7, 1
        vins v28, v3, 7, 1
        vxtr v25, v3, 7, 1
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 16, 2
        vins v27, v3, 16, 2
        vxtr v10, v3, 16, 2
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 25, 2
        vins v28, v3, 25, 2
        vxtr v11, v3, 25, 2
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 2, 2
        vins v27, v3, 2, 2
        vxtr v12, v3, 2, 2
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 11, 2
        vins v28, v3, 11, 2
        vxtr v13, v3, 11, 2
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 20, 2
        vins v27, v3, 20, 2
        vxtr v14, v3, 20, 2
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 29, 2
        vins v28, v3, 29, 2
        vxtr v15, v3, 29, 2
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 6, 2
        vins v27, v3, 6, 2
        vxtr v16, v3, 6, 2
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 15, 2
        vins v28, v3, 15, 2
        vxtr v17, v3, 15, 2
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 24, 3
        vins v27, v3, 24, 3
        vxtr v18, v3, 24, 3
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 1, 3
        vins v28, v3, 1, 3
        vxtr v19, v3, 1, 3
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 10, 3
        vins v27, v3, 10, 3
        vxtr v20, v3, 10, 3
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 19, 3
        vins v28, v3, 19, 3
        vxtr v21, v3, 19, 3
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 28, 3
        vins v27, v3, 28, 3
        vxtr v22, v3, 28, 3
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 5, 3
        vins v28, v3, 5, 3
        vxtr v23, v3, 5, 3
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 14, 3
        vins v27, v3, 14, 3
        vxtr v24, v3, 14, 3
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 23, 3
        vins v28, v3, 23, 3
        vxtr v25, v3, 23, 3
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 0, 4
        vins v27, v3, 0, 4
        vxtr v10, v3, 0, 4
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 9, 4
        vins v28, v3, 9, 4
        vxtr v11, v3, 9, 4
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 18, 4
        vins v27, v3, 18, 4
        vxtr v12, v3, 18, 4
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 27, 4
        vins v28, v3, 27, 4
        vxtr v13, v3, 27, 4
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 4, 4
        vins v27, v3, 4, 4
        vxtr v14, v3, 4, 4
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 13, 4
        vins v28, v3, 13, 4
        vxtr v15, v3, 13, 4
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 22, 4
        vins v27, v3, 22, 4
        vxtr v16, v3, 22, 4
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 31, 4
        vins v28, v3, 31, 4
        vxtr v17, v3, 31, 4
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 8, 5
        vins v27, v3, 8, 5
        vxtr v18, v3, 8, 5
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 17, 5
        vins v28, v3, 17, 5
        vxtr v19, v3, 17, 5
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 26, 5
        vins v27, v3, 26, 5
        vxtr v20, v3, 26, 5
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 3, 5
        vins v28, v3, 3, 5
        vxtr v21, v3, 3, 5
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 12, 5
        vins v27, v3, 12, 5
        vxtr v22, v3, 12, 5
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 21, 5
        vins v28, v3, 21, 5
        vxtr v23, v3, 21, 5
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 30, 5
        vins v27, v3, 30, 5
        vxtr v24, v3, 30, 5
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 7, 5
        vins v28, v3, 7, 5
        vxtr v25, v3, 7, 5
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 16, 6
        vins v27, v3, 16, 6
        vxtr v10, v3, 16, 6
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 25, 6
        vins v28, v3, 25, 6
        vxtr v11, v3, 25, 6
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 2, 6
        vins v27, v3, 2, 6
        vxtr v12, v3, 2, 6
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 11, 6
        vins v28, v3, 11, 6
        vxtr v13, v3, 11, 6
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 20, 6
        vins v27, v3, 20, 6
        vxtr v14, v3, 20, 6
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 29, 6
        vins v28, v3, 29, 6
        vxtr v15, v3, 29, 6
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 6, 6
        vins v27, v3, 6, 6
        vxtr v16, v3, 6, 6
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 15, 6
        vins v28, v3, 15, 6
        vxtr v17, v3, 15, 6
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 24, 7
        vins v27, v3, 24, 7
        vxtr v18, v3, 24, 7
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 1, 7
        vins v28, v3, 1, 7
        vxtr v19, v3, 1, 7
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 10, 7
        vins v27, v3, 10, 7
        vxtr v20, v3, 10, 7
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 19, 7
        vins v28, v3, 19, 7
        vxtr v21, v3, 19, 7
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 28, 7
        vins v27, v3, 28, 7
        vxtr v22, v3, 28, 7
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 5, 7
        vins v28, v3, 5, 7
        vxtr v23, v3, 5, 7
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 14, 7
        vins v27, v3, 14, 7
        vxtr v24, v3, 14, 7
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 23, 7
        vins v28, v3, 23, 7
        vxtr v25, v3, 23, 7
        li r5, 0x3ffff
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 0, 8
        vins v27, v3, 0, 8
        vxtr v10, v3, 0, 8
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 9, 8
        vins v28, v3, 9, 8
        vxtr v11, v3, 9, 8
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 18, 8
        vins v27, v3, 18, 8
        vxtr v12, v3, 18, 8
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 27, 8
        vins v28, v3, 27, 8
        vxtr v13, v3, 27, 8
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 4, 8
        vins v27, v3, 4, 8
        vxtr v14, v3, 4, 8
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 13, 8
        vins v28, v3, 13, 8
        vxtr v15, v3, 13, 8
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 22, 8
        vins v27, v3, 22, 8
        vxtr v16, v3, 22, 8
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 31, 8
        vins v28, v3, 31, 8
        vxtr v17, v3, 31, 8
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 8, 9
        vins v27, v3, 8, 9
        vxtr v18, v3, 8, 9
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 17, 9
        vins v28, v3, 17, 9
        vxtr v19, v3, 17, 9
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 26, 9
        vins v27, v3, 26, 9
        vxtr v20, v3, 26, 9
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 3, 9
        vins v28, v3, 3, 9
        vxtr v21, v3, 3, 9
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 12, 9
        vins v27, v3, 12, 9
        vxtr v22, v3, 12, 9
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 21, 9
        vins v28, v3, 21, 9
        vxtr v23, v3, 21, 9
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 30, 9
        vins v27, v3, 30, 9
        vxtr v24, v3, 30, 9
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 7, 9
        vins v28, v3, 7, 9
        vxtr v25, v3, 7, 9
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 16, 10
        vins v27, v3, 16, 10
        vxtr v10, v3, 16, 10
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 25, 10
        vins v28, v3, 25, 10
        vxtr v11, v3, 25, 10
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 2, 10
        vins v27, v3, 2, 10
        vxtr v12, v3, 2, 10
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 11, 10
        vins v28, v3, 11, 10
        vxtr v13, v3, 11, 10
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 20, 10
        vins v27, v3, 20, 10
        vxtr v14, v3, 20, 10
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 29, 10
        vins v28, v3, 29, 10
        vxtr v15, v3, 29, 10
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 6, 10
        vins v27, v3, 6, 10
        vxtr v16, v3, 6, 10
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 15, 10
        vins v28, v3, 15, 10
        vxtr v17, v3, 15, 10
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 24, 11
        vins v27, v3, 24, 11
        vxtr v18, v3, 24, 11
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 1, 11
        vins v28, v3, 1, 11
        vxtr v19, v3, 1, 11
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 10, 11
        vins v27, v3, 10, 11
        vxtr v20, v3, 10, 11
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 19, 11
        vins v28, v3, 19, 11
        vxtr v21, v3, 19, 11
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 28, 11
        vins v27, v3, 28, 11
        vxtr v22, v3, 28, 11
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 5, 11
        vins v28, v3, 5, 11
        vxtr v23, v3, 5, 11
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 14, 11
        vins v27, v3, 14, 11
        vxtr v24, v3, 14, 11
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 23, 11
        vins v28, v3, 23, 11
        vxtr v25, v3, 23, 11
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 0, 12
        vins v27, v3, 0, 12
        vxtr v10, v3, 0, 12
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 9, 12
        vins v28, v3, 9, 12
        vxtr v11, v3, 9, 12
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 18, 12
        vins v27, v3, 18, 12
        vxtr v12, v3, 18, 12
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 27, 12
        vins v28, v3, 27, 12
        vxtr v13, v3, 27, 12
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 4, 12
        vins v27, v3, 4, 12
        vxtr v14, v3, 4, 12
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 13, 12
        vins v28, v3, 13, 12
        vxtr v15, v3, 13, 12
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 22, 12
        vins v27, v3, 22, 12
        vxtr v16, v3, 22, 12
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 31, 12
        vins v28, v3, 31, 12
        vxtr v17, v3, 31, 12
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 8, 13
        vins v27, v3, 8, 13
        vxtr v18, v3, 8, 13
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 17, 13
        vins v28, v3, 17, 13
        vxtr v19, v3, 17, 13
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 26, 13
        vins v27, v3, 26, 13
        vxtr v20, v3, 26, 13
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 3, 13
        vins v28, v3, 3, 13
        vxtr v21, v3, 3, 13
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 12, 13
        vins v27, v3, 12, 13
        vxtr v22, v3, 12, 13
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 21, 13
        vins v28, v3, 21, 13
        vxtr v23, v3, 21, 13
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 30, 13
        vins v27, v3, 30, 13
        vxtr v24, v3, 30, 13
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 7, 13
        vins v28, v3, 7, 13
        vxtr v25, v3, 7, 13
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 16, 14
        vins v27, v3, 16, 14
        vxtr v10, v3, 16, 14
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 25, 14
        vins v28, v3, 25, 14
        vxtr v11, v3, 25, 14
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 2, 14
        vins v27, v3, 2, 14
        vxtr v12, v3, 2, 14
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 11, 14
        vins v28, v3, 11, 14
        vxtr v13, v3, 11, 14
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 20, 14
        vins v27, v3, 20, 14
        vxtr v14, v3, 20, 14
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 29, 14
        vins v28, v3, 29, 14
        vxtr v15, v3, 29, 14
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 6, 14
        vins v27, v3, 6, 14
        vxtr v16, v3, 6, 14
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 15, 14
        vins v28, v3, 15, 14
        vxtr v17, v3, 15, 14
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 24, 15
        vins v27, v3, 24, 15
        vxtr v18, v3, 24, 15
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 1, 15
        vins v28, v3, 1, 15
        vxtr v19, v3, 1, 15
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 10, 15
        vins v27, v3, 10, 15
        vxtr v20, v3, 10, 15
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 19, 15
        vins v28, v3, 19, 15
        vxtr v21, v3, 19, 15
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 28, 15
        vins v27, v3, 28, 15
        vxtr v22, v3, 28, 15
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 5, 15
        vins v28, v3, 5, 15
        vxtr v23, v3, 5, 15
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 14, 15
        vins v27, v3, 14, 15
        vxtr v24, v3, 14, 15
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 23, 15
        vins v28, v3, 23, 15
        vxtr v25, v3, 23, 15
        li r5, 0x3fffe
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 0, 16
        vins v27, v3, 0, 16
        vxtr v10, v3, 0, 16
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 9, 16
        vins v28, v3, 9, 16
        vxtr v11, v3, 9, 16
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 18, 16
        vins v27, v3, 18, 16
        vxtr v12, v3, 18, 16
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 27, 16
        vins v28, v3, 27, 16
        vxtr v13, v3, 27, 16
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 4, 16
        vins v27, v3, 4, 16
        vxtr v14, v3, 4, 16
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 13, 16
        vins v28, v3, 13, 16
        vxtr v15, v3, 13, 16
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 22, 16
        vins v27, v3, 22, 16
        vxtr v16, v3, 22, 16
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 31, 16
        vins v28, v3, 31, 16
        vxtr v17, v3, 31, 16
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 8, 17
        vins v27, v3, 8, 17
        vxtr v18, v3, 8, 17
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 17, 17
        vins v28, v3, 17, 17
        vxtr v19, v3, 17, 17
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 26, 17
        vins v27, v3, 26, 17
        vxtr v20, v3, 26, 17
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 3, 17
        vins v28, v3, 3, 17
        vxtr v21, v3, 3, 17
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 12, 17
        vins v27, v3, 12, 17
        vxtr v22, v3, 12, 17
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 21, 17
        vins v28, v3, 21, 17
        vxtr v23, v3, 21, 17
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 30, 17
        vins v27, v3, 30, 17
        vxtr v24, v3, 30, 17
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 7, 17
        vins v28, v3, 7, 17
        vxtr v25, v3, 7, 17
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 16, 18
        vins v27, v3, 16, 18
        vxtr v10, v3, 16, 18
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 25, 18
        vins v28, v3, 25, 18
        vxtr v11, v3, 25, 18
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 2, 18
        vins v27, v3, 2, 18
        vxtr v12, v3, 2, 18
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 11, 18
        vins v28, v3, 11, 18
        vxtr v13, v3, 11, 18
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 20, 18
        vins v27, v3, 20, 18
        vxtr v14, v3, 20, 18
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 29, 18
        vins v28, v3, 29, 18
        vxtr v15, v3, 29, 18
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 6, 18
        vins v27, v3, 6, 18
        vxtr v16, v3, 6, 18
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 15, 18
        vins v28, v3, 15, 18
        vxtr v17, v3, 15, 18
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 24, 19
        vins v27, v3, 24, 19
        vxtr v18, v3, 24, 19
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 1, 19
        vins v28, v3, 1, 19
        vxtr v19, v3, 1, 19
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 10, 19
        vins v27, v3, 10, 19
        vxtr v20, v3, 10, 19
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 19, 19
        vins v28, v3, 19, 19
        vxtr v21, v3, 19, 19
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 28, 19
        vins v27, v3, 28, 19
        vxtr v22, v3, 28, 19
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 5, 19
        vins v28, v3, 5, 19
        vxtr v23, v3, 5, 19
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 14, 19
        vins v27, v3, 14, 19
        vxtr v24, v3, 14, 19
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 23, 19
        vins v28, v3, 23, 19
        vxtr v25, v3, 23, 19
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 0, 20
        vins v27, v3, 0, 20
        vxtr v10, v3, 0, 20
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 9, 20
        vins v28, v3, 9, 20
        vxtr v11, v3, 9, 20
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 18, 20
        vins v27, v3, 18, 20
        vxtr v12, v3, 18, 20
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 27, 20
        vins v28, v3, 27, 20
        vxtr v13, v3, 27, 20
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 4, 20
        vins v27, v3, 4, 20
        vxtr v14, v3, 4, 20
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 13, 20
        vins v28, v3, 13, 20
        vxtr v15, v3, 13, 20
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 22, 20
        vins v27, v3, 22, 20
        vxtr v16, v3, 22, 20
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 31, 20
        vins v28, v3, 31, 20
        vxtr v17, v3, 31, 20
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 8, 21
        vins v27, v3, 8, 21
        vxtr v18, v3, 8, 21
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 17, 21
        vins v28, v3, 17, 21
        vxtr v19, v3, 17, 21
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 26, 21
        vins v27, v3, 26, 21
        vxtr v20, v3, 26, 21
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 3, 21
        vins v28, v3, 3, 21
        vxtr v21, v3, 3, 21
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 12, 21
        vins v27, v3, 12, 21
        vxtr v22, v3, 12, 21
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 21, 21
        vins v28, v3, 21, 21
        vxtr v23, v3, 21, 21
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 30, 21
        vins v27, v3, 30, 21
        vxtr v24, v3, 30, 21
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 7, 21
        vins v28, v3, 7, 21
        vxtr v25, v3, 7, 21
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 16, 22
        vins v27, v3, 16, 22
        vxtr v10, v3, 16, 22
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 25, 22
        vins v28, v3, 25, 22
        vxtr v11, v3, 25, 22
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 2, 22
        vins v27, v3, 2, 22
        vxtr v12, v3, 2, 22
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 11, 22
        vins v28, v3, 11, 22
        vxtr v13, v3, 11, 22
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 20, 22
        vins v27, v3, 20, 22
        vxtr v14, v3, 20, 22
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 29, 22
        vins v28, v3, 29, 22
        vxtr v15, v3, 29, 22
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 6, 22
        vins v27, v3, 6, 22
        vxtr v16, v3, 6, 22
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 15, 22
        vins v28, v3, 15, 22
        vxtr v17, v3, 15, 22
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 24, 23
        vins v27, v3, 24, 23
        vxtr v18, v3, 24, 23
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 1, 23
        vins v28, v3, 1, 23
        vxtr v19, v3, 1, 23
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 10, 23
        vins v27, v3, 10, 23
        vxtr v20, v3, 10, 23
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 19, 23
        vins v28, v3, 19, 23
        vxtr v21, v3, 19, 23
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 28, 23
        vins v27, v3, 28, 23
        vxtr v22, v3, 28, 23
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 5, 23
        vins v28, v3, 5, 23
        vxtr v23, v3, 5, 23
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 14, 23
        vins v27, v3, 14, 23
        vxtr v24, v3, 14, 23
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 23, 23
        vins v28, v3, 23, 23
        vxtr v25, v3, 23, 23
        li r5, 0x3fffd
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 0, 24
        vins v27, v3, 0, 24
        vxtr v10, v3, 0, 24
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 9, 24
        vins v28, v3, 9, 24
        vxtr v11, v3, 9, 24
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 18, 24
        vins v27, v3, 18, 24
        vxtr v12, v3, 18, 24
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 27, 24
        vins v28, v3, 27, 24
        vxtr v13, v3, 27, 24
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 4, 24
        vins v27, v3, 4, 24
        vxtr v14, v3, 4, 24
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 13, 24
        vins v28, v3, 13, 24
        vxtr v15, v3, 13, 24
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 22, 24
        vins v27, v3, 22, 24
        vxtr v16, v3, 22, 24
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 31, 24
        vins v28, v3, 31, 24
        vxtr v17, v3, 31, 24
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 8, 25
        vins v27, v3, 8, 25
        vxtr v18, v3, 8, 25
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 17, 25
        vins v28, v3, 17, 25
        vxtr v19, v3, 17, 25
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 26, 25
        vins v27, v3, 26, 25
        vxtr v20, v3, 26, 25
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 3, 25
        vins v28, v3, 3, 25
        vxtr v21, v3, 3, 25
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 12, 25
        vins v27, v3, 12, 25
        vxtr v22, v3, 12, 25
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 21, 25
        vins v28, v3, 21, 25
        vxtr v23, v3, 21, 25
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 30, 25
        vins v27, v3, 30, 25
        vxtr v24, v3, 30, 25
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 7, 25
        vins v28, v3, 7, 25
        vxtr v25, v3, 7, 25
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 16, 26
        vins v27, v3, 16, 26
        vxtr v10, v3, 16, 26
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 25, 26
        vins v28, v3, 25, 26
        vxtr v11, v3, 25, 26
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 2, 26
        vins v27, v3, 2, 26
        vxtr v12, v3, 2, 26
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 11, 26
        vins v28, v3, 11, 26
        vxtr v13, v3, 11, 26
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 20, 26
        vins v27, v3, 20, 26
        vxtr v14, v3, 20, 26
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 29, 26
        vins v28, v3, 29, 26
        vxtr v15, v3, 29, 26
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 6, 26
        vins v27, v3, 6, 26
        vxtr v16, v3, 6, 26
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 15, 26
        vins v28, v3, 15, 26
        vxtr v17, v3, 15, 26
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 24, 27
        vins v27, v3, 24, 27
        vxtr v18, v3, 24, 27
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 1, 27
        vins v28, v3, 1, 27
        vxtr v19, v3, 1, 27
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 10, 27
        vins v27, v3, 10, 27
        vxtr v20, v3, 10, 27
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 19, 27
        vins v28, v3, 19, 27
        vxtr v21, v3, 19, 27
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 28, 27
        vins v27, v3, 28, 27
        vxtr v22, v3, 28, 27
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 5, 27
        vins v28, v3, 5, 27
        vxtr v23, v3, 5, 27
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 14, 27
        vins v27, v3, 14, 27
        vxtr v24, v3, 14, 27
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 23, 27
        vins v28, v3, 23, 27
        vxtr v25, v3, 23, 27
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 0, 28
        vins v27, v3, 0, 28
        vxtr v10, v3, 0, 28
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 9, 28
        vins v28, v3, 9, 28
        vxtr v11, v3, 9, 28
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 18, 28
        vins v27, v3, 18, 28
        vxtr v12, v3, 18, 28
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 27, 28
        vins v28, v3, 27, 28
        vxtr v13, v3, 27, 28
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 4, 28
        vins v27, v3, 4, 28
        vxtr v14, v3, 4, 28
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 13, 28
        vins v28, v3, 13, 28
        vxtr v15, v3, 13, 28
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 22, 28
        vins v27, v3, 22, 28
        vxtr v16, v3, 22, 28
        li r5, 0x3fff8
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 31, 28
        vins v28, v3, 31, 28
        vxtr v17, v3, 31, 28
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 8, 29
        vins v27, v3, 8, 29
        vxtr v18, v3, 8, 29
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 17, 29
        vins v28, v3, 17, 29
        vxtr v19, v3, 17, 29
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 26, 29
        vins v27, v3, 26, 29
        vxtr v20, v3, 26, 29
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 3, 29
        vins v28, v3, 3, 29
        vxtr v21, v3, 3, 29
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 12, 29
        vins v27, v3, 12, 29
        vxtr v22, v3, 12, 29
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 21, 29
        vins v28, v3, 21, 29
        vxtr v23, v3, 21, 29
        li r5, 0x3fff8
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 30, 29
        vins v27, v3, 30, 29
        vxtr v24, v3, 30, 29
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 7, 29
        vins v28, v3, 7, 29
        vxtr v25, v3, 7, 29
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 16, 30
        vins v27, v3, 16, 30
        vxtr v10, v3, 16, 30
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 25, 30
        vins v28, v3, 25, 30
        vxtr v11, v3, 25, 30
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 2, 30
        vins v27, v3, 2, 30
        vxtr v12, v3, 2, 30
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 11, 30
        vins v28, v3, 11, 30
        vxtr v13, v3, 11, 30
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 20, 30
        vins v27, v3, 20, 30
        vxtr v14, v3, 20, 30
        li r5, 0x3fff8
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 29, 30
        vins v28, v3, 29, 30
        vxtr v15, v3, 29, 30
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 6, 30
        vins v27, v3, 6, 30
        vxtr v16, v3, 6, 30
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 15, 30
        vins v28, v3, 15, 30
        vxtr v17, v3, 15, 30
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v10, v3, 24, 31
        vins v27, v3, 24, 31
        vxtr v18, v3, 24, 31
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v11, v3, 1, 31
        vins v28, v3, 1, 31
        vxtr v19, v3, 1, 31
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v12, v3, 10, 31
        vins v27, v3, 10, 31
        vxtr v20, v3, 10, 31
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v13, v3, 19, 31
        vins v28, v3, 19, 31
        vxtr v21, v3, 19, 31
        li r5, 0x3fff8
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v14, v3, 28, 31
        vins v27, v3, 28, 31
        vxtr v22, v3, 28, 31
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v15, v3, 5, 31
        vins v28, v3, 5, 31
        vxtr v23, v3, 5, 31
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v16, v3, 14, 31
        vins v27, v3, 14, 31
        vxtr v24, v3, 14, 31
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v17, v3, 23, 31
        vins v28, v3, 23, 31
        vxtr v25, v3, 23, 31
        li r5, 0x3fffc
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v18, v3, 0, 32
        vins v27, v3, 0, 32
        vxtr v10, v3, 0, 32
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v19, v3, 9, 32
        vins v28, v3, 9, 32
        vxtr v11, v3, 9, 32
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v20, v3, 18, 32
        vins v27, v3, 18, 32
        vxtr v12, v3, 18, 32
        li r5, 0x3fff8
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v21, v3, 27, 32
        vins v28, v3, 27, 32
        vxtr v13, v3, 27, 32
        li r5, 0x3fffb
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v22, v3, 4, 32
        vins v27, v3, 4, 32
        vxtr v14, v3, 4, 32
        li r5, 0x3fffa
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v23, v3, 13, 32
        vins v28, v3, 13, 32
        vxtr v15, v3, 13, 32
        li r5, 0x3fff9
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v24, v3, 22, 32
        vins v27, v3, 22, 32
        vxtr v16, v3, 22, 32
        li r5, 0x3fff8
        vbcst.32 v2, r5
        vadd.32 v3, v30, v2
        vxtr v25, v3, 31, 32
        vins v28, v3, 31, 32
        vxtr v17, v3, 31, 32
        halt
