; Every field width 1 to 32 at every bit offset 0 to 7, written by dv/tests/field/gen_field_sweep.py
;! data 0x1000 4096 random
;! data 0x3000 4096 random
;! check 0x3000 4096
;! expect halt
        li r1, 0x1000
        li r2, 0x3000
        li r3, 116
        viota.32 v1
        vslli.32 v2, v1, 8
        vandi.32 v3, v1, 7
        vadd.32 v2, v2, v3
        vbcst.32 v3, r3
        vadd.32 v2, v2, v3
        vbcst.32 v4, r1
        vadd.32 v4, v4, v2
        vbcst.32 v5, r2
        vadd.32 v5, v5, v2
        vld v6, 0(r1)
        vld v7, 64(r1)
        vcmp.ltu.32 m1, v6, v7
        vld v8, 128(r1)
        vld v9, 192(r1)
        vld v10, 256(r1)
        vld v11, 320(r1)
        vld v12, 384(r1)
        vld v13, 448(r1)
        vld v14, 512(r1)
        vld v15, 576(r1)
        vld v16, 640(r1)
        vld v17, 704(r1)
        vld v18, 768(r1)
        vld v19, 832(r1)
        vld v20, 896(r1)
        vld v21, 960(r1)
        vld v22, 1024(r1)
        vld v23, 1088(r1)
        vld v24, 1152(r1)
        vld v25, 1216(r1)
        vld v26, 1280(r1)
        vld v27, 1344(r1)
        vld v28, 1408(r1)
        vld v29, 1472(r1)
        vxtr v10, v4, 32, 1
        vins v9, v5, 32, 1
        vxtr v20, v5, 32, 1
        vxtr v11, v4, 17, 1
        vins v8, v5, 17, 1
        vxtr v12, v4, 98, 1
        vins v9, v5, 98, 1
        vxtr v13, v4, 67, 1
        vins v8, v5, 67, 1
        vxtr v14, v4, 28, 1, m1
        vins v9, v5, 28, 1, m1
        vxtr v15, v4, 77, 1
        vins v8, v5, 77, 1
        vxtr v16, v4, 126, 1
        vins v9, v5, 126, 1
        vxtr v17, v4, 119, 1
        vins v8, v5, 119, 1
        vxtr v27, v5, 119, 1
        vxtr v18, v4, 120, 2
        vins v9, v5, 120, 2
        vxtr v19, v4, 97, 2, m1
        vins v8, v5, 97, 2, m1
        vxtr v20, v4, 98, 2
        vins v9, v5, 98, 2
        vxtr v21, v4, 51, 2
        vins v8, v5, 51, 2
        vxtr v22, v4, 76, 2
        vins v9, v5, 76, 2
        vxtr v23, v4, 29, 2
        vins v8, v5, 29, 2
        vxtr v24, v4, 126, 2, m1
        vins v9, v5, 126, 2, m1
        vxtr v14, v5, 126, 2
        vxtr v25, v4, 119, 2
        vins v8, v5, 119, 2
        vxtr v26, v4, 96, 3
        vins v9, v5, 96, 3
        vxtr v27, v4, 1, 3
        vins v8, v5, 1, 3
        vxtr v28, v4, 98, 3
        vins v9, v5, 98, 3
        vxtr v29, v4, 75, 3, m1
        vins v8, v5, 75, 3, m1
        vxtr v10, v4, 108, 3
        vins v9, v5, 108, 3
        vxtr v11, v4, 5, 3
        vins v8, v5, 5, 3
        vxtr v21, v5, 5, 3
        vxtr v12, v4, 118, 3
        vins v9, v5, 118, 3
        vxtr v13, v4, 119, 3
        vins v8, v5, 119, 3
        vxtr v14, v4, 64, 4, m1
        vins v9, v5, 64, 4, m1
        vxtr v15, v4, 57, 4
        vins v8, v5, 57, 4
        vxtr v16, v4, 74, 4
        vins v9, v5, 74, 4
        vxtr v17, v4, 27, 4
        vins v8, v5, 27, 4
        vxtr v18, v4, 84, 4
        vins v9, v5, 84, 4
        vxtr v28, v5, 84, 4
        vxtr v19, v4, 117, 4, m1
        vins v8, v5, 117, 4, m1
        vxtr v20, v4, 6, 4
        vins v9, v5, 6, 4
        vxtr v21, v4, 7, 4
        vins v8, v5, 7, 4
        vxtr v22, v4, 0, 5
        vins v9, v5, 0, 5
        vxtr v23, v4, 73, 5
        vins v8, v5, 73, 5
        vxtr v24, v4, 2, 5, m1
        vins v9, v5, 2, 5, m1
        vxtr v25, v4, 99, 5
        vins v8, v5, 99, 5
        vxtr v15, v5, 99, 5
        vxtr v26, v4, 116, 5
        vins v9, v5, 116, 5
        vxtr v27, v4, 53, 5
        vins v8, v5, 53, 5
        vxtr v28, v4, 110, 5
        vins v9, v5, 110, 5
        vxtr v29, v4, 95, 5, m1
        vins v8, v5, 95, 5, m1
        vxtr v10, v4, 72, 6
        vins v9, v5, 72, 6
        vxtr v11, v4, 1, 6
        vins v8, v5, 1, 6
        vxtr v12, v4, 58, 6
        vins v9, v5, 58, 6
        vxtr v22, v5, 58, 6
        vxtr v13, v4, 115, 6
        vins v8, v5, 115, 6
        vxtr v14, v4, 116, 6, m1
        vins v9, v5, 116, 6, m1
        vxtr v15, v4, 125, 6
        vins v8, v5, 125, 6
        vxtr v16, v4, 94, 6
        vins v9, v5, 94, 6
        vxtr v17, v4, 63, 6
        vins v8, v5, 63, 6
        vxtr v18, v4, 88, 7
        vins v9, v5, 88, 7
        vxtr v19, v4, 57, 7, m1
        vins v8, v5, 57, 7, m1
        vxtr v29, v5, 57, 7
        vxtr v20, v4, 114, 7
        vins v9, v5, 114, 7
        vxtr v21, v4, 59, 7
        vins v8, v5, 59, 7
        vxtr v22, v4, 116, 7
        vins v9, v5, 116, 7
        vxtr v23, v4, 93, 7
        vins v8, v5, 93, 7
        vxtr v24, v4, 78, 7, m1
        vins v9, v5, 78, 7, m1
        vxtr v25, v4, 7, 7
        vins v8, v5, 7, 7
        vxtr v26, v4, 104, 8
        vins v9, v5, 104, 8
        vxtr v16, v5, 104, 8
        vxtr v27, v4, 113, 8
        vins v8, v5, 113, 8
        vxtr v28, v4, 26, 8
        vins v9, v5, 26, 8
        vxtr v29, v4, 43, 8, m1
        vins v8, v5, 43, 8, m1
        vxtr v10, v4, 92, 8
        vins v9, v5, 92, 8
        vxtr v11, v4, 77, 8
        vins v8, v5, 77, 8
        vxtr v12, v4, 30, 8
        vins v9, v5, 30, 8
        vxtr v13, v4, 71, 8
        vins v8, v5, 71, 8
        vxtr v23, v5, 71, 8
        vxtr v14, v4, 112, 9, m1
        vins v9, v5, 112, 9, m1
        vxtr v15, v4, 81, 9
        vins v8, v5, 81, 9
        vxtr v16, v4, 106, 9
        vins v9, v5, 106, 9
        vxtr v17, v4, 91, 9
        vins v8, v5, 91, 9
        vxtr v18, v4, 52, 9
        vins v9, v5, 52, 9
        vxtr v19, v4, 77, 9, m1
        vins v8, v5, 77, 9, m1
        vxtr v20, v4, 70, 9
        vins v9, v5, 70, 9
        vxtr v10, v5, 70, 9
        vxtr v21, v4, 79, 9
        vins v8, v5, 79, 9
        vxtr v22, v4, 120, 10
        vins v9, v5, 120, 10
        vxtr v23, v4, 97, 10
        vins v8, v5, 97, 10
        vxtr v24, v4, 90, 10, m1
        vins v9, v5, 90, 10, m1
        vxtr v25, v4, 11, 10
        vins v8, v5, 11, 10
        vxtr v26, v4, 124, 10
        vins v9, v5, 124, 10
        vxtr v27, v4, 69, 10
        vins v8, v5, 69, 10
        vxtr v17, v5, 69, 10
        vxtr v28, v4, 62, 10
        vins v9, v5, 62, 10
        vxtr v29, v4, 103, 10, m1
        vins v8, v5, 103, 10, m1
        vxtr v10, v4, 104, 11
        vins v9, v5, 104, 11
        vxtr v11, v4, 89, 11
        vins v8, v5, 89, 11
        vxtr v12, v4, 42, 11
        vins v9, v5, 42, 11
        vxtr v13, v4, 91, 11
        vins v8, v5, 91, 11
        vxtr v14, v4, 68, 11, m1
        vins v9, v5, 68, 11, m1
        vxtr v24, v5, 68, 11
        vxtr v15, v4, 93, 11
        vins v8, v5, 93, 11
        vxtr v16, v4, 22, 11
        vins v9, v5, 22, 11
        vxtr v17, v4, 111, 11
        vins v8, v5, 111, 11
        vxtr v18, v4, 88, 12
        vins v9, v5, 88, 12
        vxtr v19, v4, 113, 12, m1
        vins v8, v5, 113, 12, m1
        vxtr v20, v4, 26, 12
        vins v9, v5, 26, 12
        vxtr v21, v4, 67, 12
        vins v8, v5, 67, 12
        vxtr v11, v5, 67, 12
        vxtr v22, v4, 44, 12
        vins v9, v5, 44, 12
        vxtr v23, v4, 101, 12
        vins v8, v5, 101, 12
        vxtr v24, v4, 110, 12, m1
        vins v9, v5, 110, 12, m1
        vxtr v25, v4, 95, 12
        vins v8, v5, 95, 12
        vxtr v26, v4, 120, 13
        vins v9, v5, 120, 13
        vxtr v27, v4, 1, 13
        vins v8, v5, 1, 13
        vxtr v28, v4, 66, 13
        vins v9, v5, 66, 13
        vxtr v18, v5, 66, 13
        vxtr v29, v4, 123, 13, m1
        vins v8, v5, 123, 13, m1
        vxtr v10, v4, 12, 13
        vins v9, v5, 12, 13
        vxtr v11, v4, 109, 13
        vins v8, v5, 109, 13
        vxtr v12, v4, 78, 13
        vins v9, v5, 78, 13
        vxtr v13, v4, 103, 13
        vins v8, v5, 103, 13
        vxtr v14, v4, 40, 14, m1
        vins v9, v5, 40, 14, m1
        vxtr v15, v4, 65, 14
        vins v8, v5, 65, 14
        vxtr v25, v5, 65, 14
        vxtr v16, v4, 42, 14
        vins v9, v5, 42, 14
        vxtr v17, v4, 59, 14
        vins v8, v5, 59, 14
        vxtr v18, v4, 108, 14
        vins v9, v5, 108, 14
        vxtr v19, v4, 5, 14, m1
        vins v8, v5, 5, 14, m1
        vxtr v20, v4, 54, 14
        vins v9, v5, 54, 14
        vxtr v21, v4, 87, 14
        vins v8, v5, 87, 14
        vxtr v22, v4, 64, 15
        vins v9, v5, 64, 15
        vxtr v12, v5, 64, 15
        vxtr v23, v4, 57, 15
        vins v8, v5, 57, 15
        vxtr v24, v4, 98, 15, m1
        vins v9, v5, 98, 15, m1
        vxtr v25, v4, 107, 15
        vins v8, v5, 107, 15
        vxtr v26, v4, 92, 15
        vins v9, v5, 92, 15
        vxtr v27, v4, 93, 15
        vins v8, v5, 93, 15
        vxtr v28, v4, 86, 15
        vins v9, v5, 86, 15
        vxtr v29, v4, 119, 15, m1
        vins v8, v5, 119, 15, m1
        vxtr v19, v5, 119, 15
        vxtr v10, v4, 64, 16
        vins v9, v5, 64, 16
        vxtr v11, v4, 1, 16
        vins v8, v5, 1, 16
        vxtr v12, v4, 106, 16
        vins v9, v5, 106, 16
        vxtr v13, v4, 99, 16
        vins v8, v5, 99, 16
        vxtr v14, v4, 36, 16, m1
        vins v9, v5, 36, 16, m1
        vxtr v15, v4, 85, 16
        vins v8, v5, 85, 16
        vxtr v16, v4, 54, 16
        vins v9, v5, 54, 16
        vxtr v26, v5, 54, 16
        vxtr v17, v4, 111, 16
        vins v8, v5, 111, 16
        vxtr v18, v4, 8, 17
        vins v9, v5, 8, 17
        vxtr v19, v4, 105, 17, m1
        vins v8, v5, 105, 17, m1
        vxtr v20, v4, 122, 17
        vins v9, v5, 122, 17
        vxtr v21, v4, 91, 17
        vins v8, v5, 91, 17
        vxtr v22, v4, 84, 17
        vins v9, v5, 84, 17
        vxtr v23, v4, 53, 17
        vins v8, v5, 53, 17
        vxtr v13, v5, 53, 17
        vxtr v24, v4, 110, 17, m1
        vins v9, v5, 110, 17, m1
        vxtr v25, v4, 127, 17
        vins v8, v5, 127, 17
        vxtr v26, v4, 104, 18
        vins v9, v5, 104, 18
        vxtr v27, v4, 121, 18
        vins v8, v5, 121, 18
        vxtr v28, v4, 90, 18
        vins v9, v5, 90, 18
        vxtr v29, v4, 83, 18, m1
        vins v8, v5, 83, 18, m1
        vxtr v10, v4, 108, 18
        vins v9, v5, 108, 18
        vxtr v20, v5, 108, 18
        vxtr v11, v4, 93, 18
        vins v8, v5, 93, 18
        vxtr v12, v4, 126, 18
        vins v9, v5, 126, 18
        vxtr v13, v4, 7, 18
        vins v8, v5, 7, 18
        vxtr v14, v4, 80, 19, m1
        vins v9, v5, 80, 19, m1
        vxtr v15, v4, 113, 19
        vins v8, v5, 113, 19
        vxtr v16, v4, 82, 19
        vins v9, v5, 82, 19
        vxtr v17, v4, 3, 19
        vins v8, v5, 3, 19
        vxtr v27, v5, 3, 19
        vxtr v18, v4, 60, 19
        vins v9, v5, 60, 19
        vxtr v19, v4, 125, 19, m1
        vins v8, v5, 125, 19, m1
        vxtr v20, v4, 46, 19
        vins v9, v5, 46, 19
        vxtr v21, v4, 47, 19
        vins v8, v5, 47, 19
        vxtr v22, v4, 16, 20
        vins v9, v5, 16, 20
        vxtr v23, v4, 81, 20
        vins v8, v5, 81, 20
        vxtr v24, v4, 66, 20, m1
        vins v9, v5, 66, 20, m1
        vxtr v14, v5, 66, 20
        vxtr v25, v4, 11, 20
        vins v8, v5, 11, 20
        vxtr v26, v4, 124, 20
        vins v9, v5, 124, 20
        vxtr v27, v4, 21, 20
        vins v8, v5, 21, 20
        vxtr v28, v4, 22, 20
        vins v9, v5, 22, 20
        vxtr v29, v4, 103, 20, m1
        vins v8, v5, 103, 20, m1
        vxtr v10, v4, 80, 21
        vins v9, v5, 80, 21
        vxtr v11, v4, 1, 21
        vins v8, v5, 1, 21
        vxtr v21, v5, 1, 21
        vxtr v12, v4, 114, 21
        vins v9, v5, 114, 21
        vxtr v13, v4, 123, 21
        vins v8, v5, 123, 21
        vxtr v14, v4, 4, 21, m1
        vins v9, v5, 4, 21, m1
        vxtr v15, v4, 69, 21
        vins v8, v5, 69, 21
        vxtr v16, v4, 102, 21
        vins v9, v5, 102, 21
        vxtr v17, v4, 63, 21
        vins v8, v5, 63, 21
        vxtr v18, v4, 64, 22
        vins v9, v5, 64, 22
        vxtr v28, v5, 64, 22
        vxtr v19, v4, 25, 22, m1
        vins v8, v5, 25, 22, m1
        vxtr v20, v4, 122, 22
        vins v9, v5, 122, 22
        vxtr v21, v4, 43, 22
        vins v8, v5, 43, 22
        vxtr v22, v4, 92, 22
        vins v9, v5, 92, 22
        vxtr v23, v4, 101, 22
        vins v8, v5, 101, 22
        vxtr v24, v4, 78, 22, m1
        vins v9, v5, 78, 22, m1
        vxtr v25, v4, 23, 22
        vins v8, v5, 23, 22
        vxtr v15, v5, 23, 22
        vxtr v26, v4, 40, 23
        vins v9, v5, 40, 23
        vxtr v27, v4, 121, 23
        vins v8, v5, 121, 23
        vxtr v28, v4, 42, 23
        vins v9, v5, 42, 23
        vxtr v29, v4, 67, 23, m1
        vins v8, v5, 67, 23, m1
        vxtr v10, v4, 100, 23
        vins v9, v5, 100, 23
        vxtr v11, v4, 45, 23
        vins v8, v5, 45, 23
        vxtr v12, v4, 70, 23
        vins v9, v5, 70, 23
        vxtr v22, v5, 70, 23
        vxtr v13, v4, 79, 23
        vins v8, v5, 79, 23
        vxtr v14, v4, 120, 24, m1
        vins v9, v5, 120, 24, m1
        vxtr v15, v4, 73, 24
        vins v8, v5, 73, 24
        vxtr v16, v4, 114, 24
        vins v9, v5, 114, 24
        vxtr v17, v4, 99, 24
        vins v8, v5, 99, 24
        vxtr v18, v4, 84, 24
        vins v9, v5, 84, 24
        vxtr v19, v4, 125, 24, m1
        vins v8, v5, 125, 24, m1
        vxtr v29, v5, 125, 24
        vxtr v20, v4, 78, 24
        vins v9, v5, 78, 24
        vxtr v21, v4, 127, 24
        vins v8, v5, 127, 24
        vxtr v22, v4, 24, 25
        vins v9, v5, 24, 25
        vxtr v23, v4, 1, 25
        vins v8, v5, 1, 25
        vxtr v24, v4, 98, 25, m1
        vins v9, v5, 98, 25, m1
        vxtr v25, v4, 75, 25
        vins v8, v5, 75, 25
        vxtr v26, v4, 100, 25
        vins v9, v5, 100, 25
        vxtr v16, v5, 100, 25
        vxtr v27, v4, 77, 25
        vins v8, v5, 77, 25
        vxtr v28, v4, 86, 25
        vins v9, v5, 86, 25
        vxtr v29, v4, 111, 25, m1
        vins v8, v5, 111, 25, m1
        vxtr v10, v4, 48, 26
        vins v9, v5, 48, 26
        vxtr v11, v4, 97, 26
        vins v8, v5, 97, 26
        vxtr v12, v4, 66, 26
        vins v9, v5, 66, 26
        vxtr v13, v4, 27, 26
        vins v8, v5, 27, 26
        vxtr v23, v5, 27, 26
        vxtr v14, v4, 76, 26, m1
        vins v9, v5, 76, 26, m1
        vxtr v15, v4, 69, 26
        vins v8, v5, 69, 26
        vxtr v16, v4, 54, 26
        vins v9, v5, 54, 26
        vxtr v17, v4, 119, 26
        vins v8, v5, 119, 26
        vxtr v18, v4, 96, 27
        vins v9, v5, 96, 27
        vxtr v19, v4, 105, 27, m1
        vins v8, v5, 105, 27, m1
        vxtr v20, v4, 2, 27
        vins v9, v5, 2, 27
        vxtr v10, v5, 2, 27
        vxtr v21, v4, 75, 27
        vins v8, v5, 75, 27
        vxtr v22, v4, 60, 27
        vins v9, v5, 60, 27
        vxtr v23, v4, 5, 27
        vins v8, v5, 5, 27
        vxtr v24, v4, 118, 27, m1
        vins v9, v5, 118, 27, m1
        vxtr v25, v4, 103, 27
        vins v8, v5, 103, 27
        vxtr v26, v4, 32, 28
        vins v9, v5, 32, 28
        vxtr v27, v4, 9, 28
        vins v8, v5, 9, 28
        vxtr v17, v5, 9, 28
        vxtr v28, v4, 74, 28
        vins v9, v5, 74, 28
        vxtr v29, v4, 43, 28, m1
        vins v8, v5, 43, 28, m1
        vxtr v10, v4, 116, 28
        vins v9, v5, 116, 28
        vxtr v11, v4, 117, 28
        vins v8, v5, 117, 28
        vxtr v12, v4, 110, 28
        vins v9, v5, 110, 28
        vxtr v13, v4, 63, 28
        vins v8, v5, 63, 28
        vxtr v14, v4, 112, 29, m1
        vins v9, v5, 112, 29, m1
        vxtr v24, v5, 112, 29
        vxtr v15, v4, 73, 29
        vins v8, v5, 73, 29
        vxtr v16, v4, 58, 29
        vins v9, v5, 58, 29
        vxtr v17, v4, 3, 29
        vins v8, v5, 3, 29
        vxtr v18, v4, 116, 29
        vins v9, v5, 116, 29
        vxtr v19, v4, 101, 29, m1
        vins v8, v5, 101, 29, m1
        vxtr v20, v4, 86, 29
        vins v9, v5, 86, 29
        vxtr v21, v4, 95, 29
        vins v8, v5, 95, 29
        vxtr v11, v5, 95, 29
        vxtr v22, v4, 72, 30
        vins v9, v5, 72, 30
        vxtr v23, v4, 105, 30
        vins v8, v5, 105, 30
        vxtr v24, v4, 10, 30, m1
        vins v9, v5, 10, 30, m1
        vxtr v25, v4, 115, 30
        vins v8, v5, 115, 30
        vxtr v26, v4, 76, 30
        vins v9, v5, 76, 30
        vxtr v27, v4, 37, 30
        vins v8, v5, 37, 30
        vxtr v28, v4, 94, 30
        vins v9, v5, 94, 30
        vxtr v18, v5, 94, 30
        vxtr v29, v4, 55, 30, m1
        vins v8, v5, 55, 30, m1
        vxtr v10, v4, 8, 31
        vins v9, v5, 8, 31
        vxtr v11, v4, 73, 31
        vins v8, v5, 73, 31
        vxtr v12, v4, 114, 31
        vins v9, v5, 114, 31
        vxtr v13, v4, 19, 31
        vins v8, v5, 19, 31
        vxtr v14, v4, 20, 31, m1
        vins v9, v5, 20, 31, m1
        vxtr v15, v4, 93, 31
        vins v8, v5, 93, 31
        vxtr v25, v5, 93, 31
        vxtr v16, v4, 78, 31
        vins v9, v5, 78, 31
        vxtr v17, v4, 79, 31
        vins v8, v5, 79, 31
        vxtr v18, v4, 40, 32
        vins v9, v5, 40, 32
        vxtr v19, v4, 113, 32, m1
        vins v8, v5, 113, 32, m1
        vxtr v20, v4, 106, 32
        vins v9, v5, 106, 32
        vxtr v21, v4, 67, 32
        vins v8, v5, 67, 32
        vxtr v22, v4, 92, 32
        vins v9, v5, 92, 32
        vxtr v12, v5, 92, 32
        vxtr v23, v4, 37, 32
        vins v8, v5, 37, 32
        vxtr v24, v4, 6, 32, m1
        vins v9, v5, 6, 32, m1
        vxtr v25, v4, 71, 32
        vins v8, v5, 71, 32
        halt
