; Sends every job back whole, up to sixteen per pass, until the host halts the core
;
; The host posts more jobs than the ring holds before it starts the program, and
; later holds back write responses and then write data while results go out, and
; write addresses while malformed jobs complete.
;! jobs 100
;! job_length 4097
;! short_jobs 24
;! malformed_jobs 40
;! hold_cycles 3000
        li r1, 0x03FFFFFF
        li r2, 0x28000000
        vbcst.32 v20, r1
        vbcst.32 v21, r2
        vbcst.32 v22, r0

; One rxpop of every lane, then each frame back with a release of its own
pass:   rxpop v1
        vcmp.lt.32 m1, v1, v22
        vand.32 v2, v1, v20
        vor.32 v3, v2, v21
        txpush v3, v22, m1
        jmp pass
