; A ninth push faults with STACK and leaves the eight entries, then dpop unwinds them
;! expect fault STACK 0
;! resume 300
;! data 0x0 512 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r4, 0x2000
        vld v1, 0(r0)
        vxor.32 v10, v10, v10
        li r11, 0xfffe
        li r12, 0xfffc
        li r13, 0xfff8
        li r14, 0xfff0
        li r15, 0xffe0
        li r16, 0xffc0
        li r17, 0xff80
        li r18, 0xff00
        msetl m1, r11
n1:     dbany m1, nt1
        vaddi.32 v10, v10, 1
        jmp nj1
nt1:
        msetl m2, r12
n2:     dbany m2, nt2
        vaddi.32 v10, v10, 2
        jmp nj2
nt2:
        msetl m3, r13
n3:     dbany m3, nt3
        vaddi.32 v10, v10, 3
        jmp nj3
nt3:
        msetl m4, r14
n4:     dbany m4, nt4
        vaddi.32 v10, v10, 4
        jmp nj4
nt4:
        msetl m5, r15
n5:     dbany m5, nt5
        vaddi.32 v10, v10, 5
        jmp nj5
nt5:
        msetl m6, r16
n6:     dbany m6, nt6
        vaddi.32 v10, v10, 6
        jmp nj6
nt6:
        msetl m7, r17
n7:     dbany m7, nt7
        vaddi.32 v10, v10, 7
        jmp nj7
nt7:
        msetl m1, r18
n8:     dbany m1, nt8
        vaddi.32 v10, v10, 8
        jmp nj8
nt8:
        li r20, 0xF000
        msetl m2, r20
ninth:  dbany m2, deeper | vadd.32 v10, v10, v1 | sw r20, 192(r4)
        vaddi.32 v10, v10, 30
deeper: vaddi.32 v10, v10, 31
nj8:    vslli.32 v10, v10, 1
nj7:    vslli.32 v10, v10, 1
nj6:    vslli.32 v10, v10, 1
nj5:    vslli.32 v10, v10, 1
nj4:    vslli.32 v10, v10, 1
nj3:    vslli.32 v10, v10, 1
nj2:    vslli.32 v10, v10, 1
nj1:    vslli.32 v10, v10, 1
        vst v10, 0(r4)
        halt
        .org 300
        exget r5
        dpop
        dpop
        dpop
        dpop
        dpop
        dpop
        dpop
        dpop
        exget r6 | vaddi.32 v10, v10, 1
        vst v10, 64(r4)
        halt
