; Checksums whose folded sum is 0xFFFF: with the zero option the result is
; 0xFFFF, as UDP requires, and without it 0x0000
;! data 0x0 1024 random
;! data 0x2000 256 zero
;! check 0x2000 256
        li r1, 0x2000
        li r2, -1
        li r3, 0x1234
        li r4, 0xEDCB
        li r9, 0xFFFF

; Words 0xFFFF 0xFFFF, then 0x1234 0xEDCB
        sw r2, 0(r1)
        sh r3, 64(r1)
        sh r4, 66(r1)
        li r5, 2
        li r6, 4

; Zero option on two and four bytes, and on two bytes with a seed of zero sum
        csum.z r10, r1, r5, r0
        csum.z r11, r1, r6, r0
        addi r7, r1, 64
        csum.z r12, r7, r6, r0
        li r8, 0xFFFF0000
        csum.z r13, r7, r6, r8
        csum r14, r1, r6, r0
        csum r15, r7, r6, r0

; Results against the rule of the instruction set, then stored for the model
        sw r10, 128(r1)
        sw r11, 132(r1)
        sw r12, 136(r1)
        sw r13, 140(r1)
        sw r14, 144(r1)
        sw r15, 148(r1)
        bne r10, r9, bad
        bne r11, r9, bad
        bne r12, r9, bad
        bne r13, r9, bad
        bne r14, r0, bad
        bne r15, r0, bad
        halt
; A misaligned load faults the run, which expects a halt
bad:    lw r16, 1(r0)
        halt
