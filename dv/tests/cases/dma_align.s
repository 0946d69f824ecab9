; Block read and write at every alignment class: host offsets 0, 1, 17, 63, data memory offsets 0, 1, 2, 3, 62, lengths 1, 3, 64, 65, 200, and length zero
; Written by dv/tests/dma/gen_dma.py.
;! data 0x0 0x4000 random
;! data 0x10000 0xca00 zero
;! data 0x3f000 0x1000 random
;! check 0x0 0x4000
;! check 0x10000 0xca00
;! host 0x123450000 0x20000 random
; cases 0 to 7
        li r2, 0x23450000
        li r3, 0x1
        li r4, 0x10000
        li r5, 1
        dmrd t0, r2, r4, r5
        li r2, 0x23450200
        li r3, 0x1
        li r4, 0x10200
        li r5, 3
        dmrd t1, r2, r4, r5
        li r2, 0x23450400
        li r3, 0x1
        li r4, 0x10400
        li r5, 64
        dmrd t2, r2, r4, r5
        li r2, 0x23450600
        li r3, 0x1
        li r4, 0x10600
        li r5, 65
        dmrd t3, r2, r4, r5
        li r2, 0x23450800
        li r3, 0x1
        li r4, 0x10800
        li r5, 200
        dmrd t4, r2, r4, r5
        li r2, 0x23450a00
        li r3, 0x1
        li r4, 0x10a01
        li r5, 1
        dmrd t5, r2, r4, r5
        li r2, 0x23450c00
        li r3, 0x1
        li r4, 0x10c01
        li r5, 3
        dmrd t6, r2, r4, r5
        li r2, 0x23450e00
        li r3, 0x1
        li r4, 0x10e01
        li r5, 64
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0xffff8001
        li r3, 0x6
        li r4, 0x10000
        li r5, 1
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0xffff8201
        li r3, 0x6
        li r4, 0x10200
        li r5, 3
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0xffff8401
        li r3, 0x6
        li r4, 0x10400
        li r5, 64
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0xffff8601
        li r3, 0x6
        li r4, 0x10600
        li r5, 65
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0xffff8801
        li r3, 0x6
        li r4, 0x10800
        li r5, 200
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0xffff8a01
        li r3, 0x6
        li r4, 0x10a01
        li r5, 1
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0xffff8c01
        li r3, 0x6
        li r4, 0x10c01
        li r5, 3
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0xffff8e01
        li r3, 0x6
        li r4, 0x10e01
        li r5, 64
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 8 to 15
        li r2, 0x23451000
        li r3, 0x1
        li r4, 0x11001
        li r5, 65
        dmrd t0, r2, r4, r5
        li r2, 0x23451200
        li r3, 0x1
        li r4, 0x11201
        li r5, 200
        dmrd t1, r2, r4, r5
        li r2, 0x23451400
        li r3, 0x1
        li r4, 0x11402
        li r5, 1
        dmrd t2, r2, r4, r5
        li r2, 0x23451600
        li r3, 0x1
        li r4, 0x11602
        li r5, 3
        dmrd t3, r2, r4, r5
        li r2, 0x23451800
        li r3, 0x1
        li r4, 0x11802
        li r5, 64
        dmrd t4, r2, r4, r5
        li r2, 0x23451a00
        li r3, 0x1
        li r4, 0x11a02
        li r5, 65
        dmrd t5, r2, r4, r5
        li r2, 0x23451c00
        li r3, 0x1
        li r4, 0x11c02
        li r5, 200
        dmrd t6, r2, r4, r5
        li r2, 0x23451e00
        li r3, 0x1
        li r4, 0x11e03
        li r5, 1
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0xffff9001
        li r3, 0x6
        li r4, 0x11001
        li r5, 65
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0xffff9201
        li r3, 0x6
        li r4, 0x11201
        li r5, 200
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0xffff9401
        li r3, 0x6
        li r4, 0x11402
        li r5, 1
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0xffff9601
        li r3, 0x6
        li r4, 0x11602
        li r5, 3
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0xffff9801
        li r3, 0x6
        li r4, 0x11802
        li r5, 64
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0xffff9a01
        li r3, 0x6
        li r4, 0x11a02
        li r5, 65
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0xffff9c01
        li r3, 0x6
        li r4, 0x11c02
        li r5, 200
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0xffff9e01
        li r3, 0x6
        li r4, 0x11e03
        li r5, 1
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 16 to 23
        li r2, 0x23452000
        li r3, 0x1
        li r4, 0x12003
        li r5, 3
        dmrd t0, r2, r4, r5
        li r2, 0x23452200
        li r3, 0x1
        li r4, 0x12203
        li r5, 64
        dmrd t1, r2, r4, r5
        li r2, 0x23452400
        li r3, 0x1
        li r4, 0x12403
        li r5, 65
        dmrd t2, r2, r4, r5
        li r2, 0x23452600
        li r3, 0x1
        li r4, 0x12603
        li r5, 200
        dmrd t3, r2, r4, r5
        li r2, 0x23452800
        li r3, 0x1
        li r4, 0x1283e
        li r5, 1
        dmrd t4, r2, r4, r5
        li r2, 0x23452a00
        li r3, 0x1
        li r4, 0x12a3e
        li r5, 3
        dmrd t5, r2, r4, r5
        li r2, 0x23452c00
        li r3, 0x1
        li r4, 0x12c3e
        li r5, 64
        dmrd t6, r2, r4, r5
        li r2, 0x23452e00
        li r3, 0x1
        li r4, 0x12e3e
        li r5, 65
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0xffffa001
        li r3, 0x6
        li r4, 0x12003
        li r5, 3
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0xffffa201
        li r3, 0x6
        li r4, 0x12203
        li r5, 64
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0xffffa401
        li r3, 0x6
        li r4, 0x12403
        li r5, 65
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0xffffa601
        li r3, 0x6
        li r4, 0x12603
        li r5, 200
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0xffffa801
        li r3, 0x6
        li r4, 0x1283e
        li r5, 1
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0xffffaa01
        li r3, 0x6
        li r4, 0x12a3e
        li r5, 3
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0xffffac01
        li r3, 0x6
        li r4, 0x12c3e
        li r5, 64
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0xffffae01
        li r3, 0x6
        li r4, 0x12e3e
        li r5, 65
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 24 to 31
        li r2, 0x23453000
        li r3, 0x1
        li r4, 0x1303e
        li r5, 200
        dmrd t0, r2, r4, r5
        li r2, 0x23453201
        li r3, 0x1
        li r4, 0x13200
        li r5, 1
        dmrd t1, r2, r4, r5
        li r2, 0x23453401
        li r3, 0x1
        li r4, 0x13400
        li r5, 3
        dmrd t2, r2, r4, r5
        li r2, 0x23453601
        li r3, 0x1
        li r4, 0x13600
        li r5, 64
        dmrd t3, r2, r4, r5
        li r2, 0x23453801
        li r3, 0x1
        li r4, 0x13800
        li r5, 65
        dmrd t4, r2, r4, r5
        li r2, 0x23453a01
        li r3, 0x1
        li r4, 0x13a00
        li r5, 200
        dmrd t5, r2, r4, r5
        li r2, 0x23453c01
        li r3, 0x1
        li r4, 0x13c01
        li r5, 1
        dmrd t6, r2, r4, r5
        li r2, 0x23453e01
        li r3, 0x1
        li r4, 0x13e01
        li r5, 3
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0xffffb001
        li r3, 0x6
        li r4, 0x1303e
        li r5, 200
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0xffffb211
        li r3, 0x6
        li r4, 0x13200
        li r5, 1
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0xffffb411
        li r3, 0x6
        li r4, 0x13400
        li r5, 3
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0xffffb611
        li r3, 0x6
        li r4, 0x13600
        li r5, 64
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0xffffb811
        li r3, 0x6
        li r4, 0x13800
        li r5, 65
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0xffffba11
        li r3, 0x6
        li r4, 0x13a00
        li r5, 200
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0xffffbc11
        li r3, 0x6
        li r4, 0x13c01
        li r5, 1
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0xffffbe11
        li r3, 0x6
        li r4, 0x13e01
        li r5, 3
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 32 to 39
        li r2, 0x23454001
        li r3, 0x1
        li r4, 0x14001
        li r5, 64
        dmrd t0, r2, r4, r5
        li r2, 0x23454201
        li r3, 0x1
        li r4, 0x14201
        li r5, 65
        dmrd t1, r2, r4, r5
        li r2, 0x23454401
        li r3, 0x1
        li r4, 0x14401
        li r5, 200
        dmrd t2, r2, r4, r5
        li r2, 0x23454601
        li r3, 0x1
        li r4, 0x14602
        li r5, 1
        dmrd t3, r2, r4, r5
        li r2, 0x23454801
        li r3, 0x1
        li r4, 0x14802
        li r5, 3
        dmrd t4, r2, r4, r5
        li r2, 0x23454a01
        li r3, 0x1
        li r4, 0x14a02
        li r5, 64
        dmrd t5, r2, r4, r5
        li r2, 0x23454c01
        li r3, 0x1
        li r4, 0x14c02
        li r5, 65
        dmrd t6, r2, r4, r5
        li r2, 0x23454e01
        li r3, 0x1
        li r4, 0x14e02
        li r5, 200
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0xffffc011
        li r3, 0x6
        li r4, 0x14001
        li r5, 64
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0xffffc211
        li r3, 0x6
        li r4, 0x14201
        li r5, 65
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0xffffc411
        li r3, 0x6
        li r4, 0x14401
        li r5, 200
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0xffffc611
        li r3, 0x6
        li r4, 0x14602
        li r5, 1
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0xffffc811
        li r3, 0x6
        li r4, 0x14802
        li r5, 3
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0xffffca11
        li r3, 0x6
        li r4, 0x14a02
        li r5, 64
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0xffffcc11
        li r3, 0x6
        li r4, 0x14c02
        li r5, 65
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0xffffce11
        li r3, 0x6
        li r4, 0x14e02
        li r5, 200
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 40 to 47
        li r2, 0x23455001
        li r3, 0x1
        li r4, 0x15003
        li r5, 1
        dmrd t0, r2, r4, r5
        li r2, 0x23455201
        li r3, 0x1
        li r4, 0x15203
        li r5, 3
        dmrd t1, r2, r4, r5
        li r2, 0x23455401
        li r3, 0x1
        li r4, 0x15403
        li r5, 64
        dmrd t2, r2, r4, r5
        li r2, 0x23455601
        li r3, 0x1
        li r4, 0x15603
        li r5, 65
        dmrd t3, r2, r4, r5
        li r2, 0x23455801
        li r3, 0x1
        li r4, 0x15803
        li r5, 200
        dmrd t4, r2, r4, r5
        li r2, 0x23455a01
        li r3, 0x1
        li r4, 0x15a3e
        li r5, 1
        dmrd t5, r2, r4, r5
        li r2, 0x23455c01
        li r3, 0x1
        li r4, 0x15c3e
        li r5, 3
        dmrd t6, r2, r4, r5
        li r2, 0x23455e01
        li r3, 0x1
        li r4, 0x15e3e
        li r5, 64
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0xffffd011
        li r3, 0x6
        li r4, 0x15003
        li r5, 1
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0xffffd211
        li r3, 0x6
        li r4, 0x15203
        li r5, 3
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0xffffd411
        li r3, 0x6
        li r4, 0x15403
        li r5, 64
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0xffffd611
        li r3, 0x6
        li r4, 0x15603
        li r5, 65
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0xffffd811
        li r3, 0x6
        li r4, 0x15803
        li r5, 200
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0xffffda11
        li r3, 0x6
        li r4, 0x15a3e
        li r5, 1
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0xffffdc11
        li r3, 0x6
        li r4, 0x15c3e
        li r5, 3
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0xffffde11
        li r3, 0x6
        li r4, 0x15e3e
        li r5, 64
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 48 to 55
        li r2, 0x23456001
        li r3, 0x1
        li r4, 0x1603e
        li r5, 65
        dmrd t0, r2, r4, r5
        li r2, 0x23456201
        li r3, 0x1
        li r4, 0x1623e
        li r5, 200
        dmrd t1, r2, r4, r5
        li r2, 0x23456411
        li r3, 0x1
        li r4, 0x16400
        li r5, 1
        dmrd t2, r2, r4, r5
        li r2, 0x23456611
        li r3, 0x1
        li r4, 0x16600
        li r5, 3
        dmrd t3, r2, r4, r5
        li r2, 0x23456811
        li r3, 0x1
        li r4, 0x16800
        li r5, 64
        dmrd t4, r2, r4, r5
        li r2, 0x23456a11
        li r3, 0x1
        li r4, 0x16a00
        li r5, 65
        dmrd t5, r2, r4, r5
        li r2, 0x23456c11
        li r3, 0x1
        li r4, 0x16c00
        li r5, 200
        dmrd t6, r2, r4, r5
        li r2, 0x23456e11
        li r3, 0x1
        li r4, 0x16e01
        li r5, 1
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0xffffe011
        li r3, 0x6
        li r4, 0x1603e
        li r5, 65
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0xffffe211
        li r3, 0x6
        li r4, 0x1623e
        li r5, 200
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0xffffe43f
        li r3, 0x6
        li r4, 0x16400
        li r5, 1
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0xffffe63f
        li r3, 0x6
        li r4, 0x16600
        li r5, 3
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0xffffe83f
        li r3, 0x6
        li r4, 0x16800
        li r5, 64
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0xffffea3f
        li r3, 0x6
        li r4, 0x16a00
        li r5, 65
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0xffffec3f
        li r3, 0x6
        li r4, 0x16c00
        li r5, 200
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0xffffee3f
        li r3, 0x6
        li r4, 0x16e01
        li r5, 1
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 56 to 63
        li r2, 0x23457011
        li r3, 0x1
        li r4, 0x17001
        li r5, 3
        dmrd t0, r2, r4, r5
        li r2, 0x23457211
        li r3, 0x1
        li r4, 0x17201
        li r5, 64
        dmrd t1, r2, r4, r5
        li r2, 0x23457411
        li r3, 0x1
        li r4, 0x17401
        li r5, 65
        dmrd t2, r2, r4, r5
        li r2, 0x23457611
        li r3, 0x1
        li r4, 0x17601
        li r5, 200
        dmrd t3, r2, r4, r5
        li r2, 0x23457811
        li r3, 0x1
        li r4, 0x17802
        li r5, 1
        dmrd t4, r2, r4, r5
        li r2, 0x23457a11
        li r3, 0x1
        li r4, 0x17a02
        li r5, 3
        dmrd t5, r2, r4, r5
        li r2, 0x23457c11
        li r3, 0x1
        li r4, 0x17c02
        li r5, 64
        dmrd t6, r2, r4, r5
        li r2, 0x23457e11
        li r3, 0x1
        li r4, 0x17e02
        li r5, 65
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0xfffff03f
        li r3, 0x6
        li r4, 0x17001
        li r5, 3
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0xfffff23f
        li r3, 0x6
        li r4, 0x17201
        li r5, 64
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0xfffff43f
        li r3, 0x6
        li r4, 0x17401
        li r5, 65
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0xfffff63f
        li r3, 0x6
        li r4, 0x17601
        li r5, 200
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0xfffff83f
        li r3, 0x6
        li r4, 0x17802
        li r5, 1
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0xfffffa3f
        li r3, 0x6
        li r4, 0x17a02
        li r5, 3
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0xfffffc3f
        li r3, 0x6
        li r4, 0x17c02
        li r5, 64
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0xfffffe3f
        li r3, 0x6
        li r4, 0x17e02
        li r5, 65
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 64 to 71
        li r2, 0x23458011
        li r3, 0x1
        li r4, 0x18002
        li r5, 200
        dmrd t0, r2, r4, r5
        li r2, 0x23458211
        li r3, 0x1
        li r4, 0x18203
        li r5, 1
        dmrd t1, r2, r4, r5
        li r2, 0x23458411
        li r3, 0x1
        li r4, 0x18403
        li r5, 3
        dmrd t2, r2, r4, r5
        li r2, 0x23458611
        li r3, 0x1
        li r4, 0x18603
        li r5, 64
        dmrd t3, r2, r4, r5
        li r2, 0x23458811
        li r3, 0x1
        li r4, 0x18803
        li r5, 65
        dmrd t4, r2, r4, r5
        li r2, 0x23458a11
        li r3, 0x1
        li r4, 0x18a03
        li r5, 200
        dmrd t5, r2, r4, r5
        li r2, 0x23458c11
        li r3, 0x1
        li r4, 0x18c3e
        li r5, 1
        dmrd t6, r2, r4, r5
        li r2, 0x23458e11
        li r3, 0x1
        li r4, 0x18e3e
        li r5, 3
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0x3f
        li r3, 0x7
        li r4, 0x18002
        li r5, 200
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0x23f
        li r3, 0x7
        li r4, 0x18203
        li r5, 1
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0x43f
        li r3, 0x7
        li r4, 0x18403
        li r5, 3
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0x63f
        li r3, 0x7
        li r4, 0x18603
        li r5, 64
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0x83f
        li r3, 0x7
        li r4, 0x18803
        li r5, 65
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0xa3f
        li r3, 0x7
        li r4, 0x18a03
        li r5, 200
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0xc3f
        li r3, 0x7
        li r4, 0x18c3e
        li r5, 1
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0xe3f
        li r3, 0x7
        li r4, 0x18e3e
        li r5, 3
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 72 to 79
        li r2, 0x23459011
        li r3, 0x1
        li r4, 0x1903e
        li r5, 64
        dmrd t0, r2, r4, r5
        li r2, 0x23459211
        li r3, 0x1
        li r4, 0x1923e
        li r5, 65
        dmrd t1, r2, r4, r5
        li r2, 0x23459411
        li r3, 0x1
        li r4, 0x1943e
        li r5, 200
        dmrd t2, r2, r4, r5
        li r2, 0x2345963f
        li r3, 0x1
        li r4, 0x19600
        li r5, 1
        dmrd t3, r2, r4, r5
        li r2, 0x2345983f
        li r3, 0x1
        li r4, 0x19800
        li r5, 3
        dmrd t4, r2, r4, r5
        li r2, 0x23459a3f
        li r3, 0x1
        li r4, 0x19a00
        li r5, 64
        dmrd t5, r2, r4, r5
        li r2, 0x23459c3f
        li r3, 0x1
        li r4, 0x19c00
        li r5, 65
        dmrd t6, r2, r4, r5
        li r2, 0x23459e3f
        li r3, 0x1
        li r4, 0x19e00
        li r5, 200
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0x103f
        li r3, 0x7
        li r4, 0x1903e
        li r5, 64
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0x123f
        li r3, 0x7
        li r4, 0x1923e
        li r5, 65
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0x143f
        li r3, 0x7
        li r4, 0x1943e
        li r5, 200
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0x1600
        li r3, 0x7
        li r4, 0x19600
        li r5, 1
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0x1800
        li r3, 0x7
        li r4, 0x19800
        li r5, 3
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0x1a00
        li r3, 0x7
        li r4, 0x19a00
        li r5, 64
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0x1c00
        li r3, 0x7
        li r4, 0x19c00
        li r5, 65
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0x1e00
        li r3, 0x7
        li r4, 0x19e00
        li r5, 200
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 80 to 87
        li r2, 0x2345a03f
        li r3, 0x1
        li r4, 0x1a001
        li r5, 1
        dmrd t0, r2, r4, r5
        li r2, 0x2345a23f
        li r3, 0x1
        li r4, 0x1a201
        li r5, 3
        dmrd t1, r2, r4, r5
        li r2, 0x2345a43f
        li r3, 0x1
        li r4, 0x1a401
        li r5, 64
        dmrd t2, r2, r4, r5
        li r2, 0x2345a63f
        li r3, 0x1
        li r4, 0x1a601
        li r5, 65
        dmrd t3, r2, r4, r5
        li r2, 0x2345a83f
        li r3, 0x1
        li r4, 0x1a801
        li r5, 200
        dmrd t4, r2, r4, r5
        li r2, 0x2345aa3f
        li r3, 0x1
        li r4, 0x1aa02
        li r5, 1
        dmrd t5, r2, r4, r5
        li r2, 0x2345ac3f
        li r3, 0x1
        li r4, 0x1ac02
        li r5, 3
        dmrd t6, r2, r4, r5
        li r2, 0x2345ae3f
        li r3, 0x1
        li r4, 0x1ae02
        li r5, 64
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0x2000
        li r3, 0x7
        li r4, 0x1a001
        li r5, 1
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0x2200
        li r3, 0x7
        li r4, 0x1a201
        li r5, 3
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0x2400
        li r3, 0x7
        li r4, 0x1a401
        li r5, 64
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0x2600
        li r3, 0x7
        li r4, 0x1a601
        li r5, 65
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0x2800
        li r3, 0x7
        li r4, 0x1a801
        li r5, 200
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0x2a00
        li r3, 0x7
        li r4, 0x1aa02
        li r5, 1
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0x2c00
        li r3, 0x7
        li r4, 0x1ac02
        li r5, 3
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0x2e00
        li r3, 0x7
        li r4, 0x1ae02
        li r5, 64
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 88 to 95
        li r2, 0x2345b03f
        li r3, 0x1
        li r4, 0x1b002
        li r5, 65
        dmrd t0, r2, r4, r5
        li r2, 0x2345b23f
        li r3, 0x1
        li r4, 0x1b202
        li r5, 200
        dmrd t1, r2, r4, r5
        li r2, 0x2345b43f
        li r3, 0x1
        li r4, 0x1b403
        li r5, 1
        dmrd t2, r2, r4, r5
        li r2, 0x2345b63f
        li r3, 0x1
        li r4, 0x1b603
        li r5, 3
        dmrd t3, r2, r4, r5
        li r2, 0x2345b83f
        li r3, 0x1
        li r4, 0x1b803
        li r5, 64
        dmrd t4, r2, r4, r5
        li r2, 0x2345ba3f
        li r3, 0x1
        li r4, 0x1ba03
        li r5, 65
        dmrd t5, r2, r4, r5
        li r2, 0x2345bc3f
        li r3, 0x1
        li r4, 0x1bc03
        li r5, 200
        dmrd t6, r2, r4, r5
        li r2, 0x2345be3f
        li r3, 0x1
        li r4, 0x1be3e
        li r5, 1
        dmrd t7, r2, r4, r5
        dmwait r10, t0
        li r2, 0x3000
        li r3, 0x7
        li r4, 0x1b002
        li r5, 65
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0x3200
        li r3, 0x7
        li r4, 0x1b202
        li r5, 200
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0x3400
        li r3, 0x7
        li r4, 0x1b403
        li r5, 1
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0x3600
        li r3, 0x7
        li r4, 0x1b603
        li r5, 3
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0x3800
        li r3, 0x7
        li r4, 0x1b803
        li r5, 64
        dmwr t4, r2, r4, r5
        dmwait r15, t5
        li r2, 0x3a00
        li r3, 0x7
        li r4, 0x1ba03
        li r5, 65
        dmwr t5, r2, r4, r5
        dmwait r16, t6
        li r2, 0x3c00
        li r3, 0x7
        li r4, 0x1bc03
        li r5, 200
        dmwr t6, r2, r4, r5
        dmwait r17, t7
        li r2, 0x3e00
        li r3, 0x7
        li r4, 0x1be3e
        li r5, 1
        dmwr t7, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        dmwait r15, t5
        dmwait r16, t6
        dmwait r17, t7
; cases 96 to 100
        li r2, 0x2345c03f
        li r3, 0x1
        li r4, 0x1c03e
        li r5, 3
        dmrd t0, r2, r4, r5
        li r2, 0x2345c23f
        li r3, 0x1
        li r4, 0x1c23e
        li r5, 64
        dmrd t1, r2, r4, r5
        li r2, 0x2345c43f
        li r3, 0x1
        li r4, 0x1c43e
        li r5, 65
        dmrd t2, r2, r4, r5
        li r2, 0x2345c63f
        li r3, 0x1
        li r4, 0x1c63e
        li r5, 200
        dmrd t3, r2, r4, r5
        li r2, 0x2345c800
        li r3, 0x1
        li r4, 0x1c807
        li r5, 0
        dmrd t4, r2, r4, r5
        dmwait r10, t0
        li r2, 0x4000
        li r3, 0x7
        li r4, 0x1c03e
        li r5, 3
        dmwr t0, r2, r4, r5
        dmwait r11, t1
        li r2, 0x4200
        li r3, 0x7
        li r4, 0x1c23e
        li r5, 64
        dmwr t1, r2, r4, r5
        dmwait r12, t2
        li r2, 0x4400
        li r3, 0x7
        li r4, 0x1c43e
        li r5, 65
        dmwr t2, r2, r4, r5
        dmwait r13, t3
        li r2, 0x4600
        li r3, 0x7
        li r4, 0x1c63e
        li r5, 200
        dmwr t3, r2, r4, r5
        dmwait r14, t4
        li r2, 0x4809
        li r3, 0x7
        li r4, 0x1c807
        li r5, 0
        dmwr t4, r2, r4, r5
        dmwait r10, t0
        dmwait r11, t1
        dmwait r12, t2
        dmwait r13, t3
        dmwait r14, t4
        halt
