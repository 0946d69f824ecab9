; Divergent code and zero-overhead loops: a join at the loop end, a per-lane loop
; inside a hardware loop, and dpop at a loop end
;! data 0x0 512 random
;! data 0x2000 512 zero
;! check 0x2000 512
        li r4, 0x2000
        li r1, 0x5A5A
        msetl m1, r1
        vld v1, 0(r0)
        vld v2, 64(r0)
        vandi.32 v2, v2, 7
        vaddi.32 v2, v2, 1
        vxor.32 v10, v10, v10
; if-else in the body, both paths join at the loop's last bundle
        loopi 3, end_a
split_a: dbany m1, then_a
        vaddi.32 v10, v10, 1 | addi r10, r10, 1
        jmp end_a
then_a: vaddi.32 v10, v10, 2 | addi r11, r11, 1
end_a:  vslli.32 v10, v10, 1 | addi r12, r12, 1
        vst v10, 0(r4)
; a per-lane loop with a divergent back edge, run by a hardware loop
        li r6, 2
        loop r6, end_b
        vxor.32 v3, v3, v3
walk_b: vaddi.32 v3, v3, 1 | addi r13, r13, 1
        vcmp.ltu.32 m2, v3, v2
        vadd.32 v10, v10, v3
back_b: dball m2, walk_b
end_b:  vaddi.32 v10, v10, 3 | exget r14
        vst v10, 64(r4)
; dpop at the loop end gives up the join, named beyond the loop
        loopi 2, end_c
split_c: dbany m1, then_c, after_c
        vaddi.32 v10, v10, 5
        jmp end_c
then_c: vaddi.32 v10, v10, 7 | exget r15
end_c:  dpop | vaddi.32 v10, v10, 9
after_c: exget r17
        vst v10, 128(r4)
; an inner loop inside one path of a divergent branch
split_d: dball m1, then_d
        loopi 4, end_d
        vaddi.32 v10, v10, 1
end_d:  addi r18, r18, 1
        jmp join_d
then_d: loopi 2, end_e
end_e:  vsubi.32 v10, v10, 1 | addi r19, r19, 1
join_d: exget r20
        vst v10, 192(r4)
        halt
