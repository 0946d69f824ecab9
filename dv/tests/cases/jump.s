; jmp, jal and jr, forward and backward
;! expect halt
        jmp start
        .org 20
back:   addi r2, r2, 7
        jr r31
sub:    addi r3, r3, 1
        jr r30
start:  jal r31, back
        addi r4, r4, 1
        jal r30, sub
        jal r30, sub
        jal r0, over
        addi r4, r4, 100
over:   li r6, 60
        jr r6
        .org 60
        addi r5, r5, 9
        li r7, 0x1040
        jr r7
        .org 64
        addi r8, r8, 1
        jmp last
        addi r8, r8, 100
last:   jal r9, end
end:    halt
