; Conditional branches, both hints, taken and not taken
;! expect halt
        li r1, -3
        li r2, 5
        li r3, 5
        beq r2, r3, t1
        addi r10, r10, 1
t1:     beq.t r2, r1, t2
        addi r10, r10, 2
t2:     bne r2, r1, t3
        addi r10, r10, 4
t3:     bne.t r2, r3, t4
        addi r10, r10, 8
t4:     blt r1, r2, t5
        addi r10, r10, 16
t5:     blt.t r2, r1, t6
        addi r10, r10, 32
t6:     bge r2, r3, t7
        addi r10, r10, 64
t7:     bge.t r1, r2, t8
        addi r10, r10, 128
t8:     bltu r2, r1, t9
        addi r10, r10, 256
t9:     bltu.t r1, r2, t10
        addi r10, r10, 512
t10:    bgeu r1, r2, t11
        addi r10, r10, 1024
t11:    bgeu.t r2, r1, t12
        addi r10, r10, 2048
t12:    beq.t r0, r0, t13
        addi r10, r10, 4096
t13:    beq r0, r0, t14
        addi r10, r10, 8192
t14:    bne r0, r0, t15
        addi r10, r10, 1
t15:    bne.t r0, r0, t16
        addi r10, r10, 1
; back-to-back branches and a backward branch hinted taken
t16:    li r4, 6
back:   addi r4, r4, -1
        bne.t r4, r0, back
        li r5, 6
back2:  addi r5, r5, -1
        addi r11, r11, 3
        bne r5, r0, back2
        beq r4, r0, t17
t17:    beq.t r4, r0, t18
t18:    bne r4, r0, t19
        bne.t r4, r0, t19
        addi r12, r12, 1
t19:    halt
