; CTRL.HALT while a long CRC is in flight; a debug read of its result waits
;! scenario halt_busy
;! data 0x0 65536 random
;! halt_after 300
;! pending 10
;! watchdog 6000
        crcctx ctx0, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r20, r21
        li r1, 0
        li r2, 65535
        vld v1, 0(r0)
        ccrc r10, r1, r2, ctx0
        vadd.32 v2, v1, v1
        add r11, r10, r10
        addi r12, r11, 1
        halt
