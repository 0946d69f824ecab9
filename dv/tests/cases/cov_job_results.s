; Short results and drops against a slow write address channel, into a
; completion ring of 32 entries
;
; The first two passes send 16 jobs each back whole, and the last two drop
; theirs. The memory takes few write addresses, so the result address queue
; and the tx queue fill and the queue instructions behind a waiting txpush
; pile up, and then the drops fill the completion queue. The host takes no
; completion until the program halts, so the last 32 entries find the ring full.
;! jobs 64
;! job_length 1 200
;! cq_log2 5
;! mem_ready_pct 3 100 100
;! mem_resp_pct 90 90
;! mem_latency 4 60
        li r1, 0x03FFFFFF
        li r2, 0x28000000
        li r4, 0x2C000000
        li r6, 2
        vbcst.32 v20, r1
        vbcst.32 v21, r2
        vbcst.32 v22, r0
        vbcst.32 v24, r4

; Up to 16 jobs per pass, each sent back or dropped with a release of its own frame
pass:   rxpop v1
        vcmp.lt.32 m1, v1, v22
        vand.32 v2, v1, v20
        vor.32 v3, v2, v21
        blt r0, r6, push
        vor.32 v3, v2, v24
push:   txpush v3, v22, m1
        addi r6, r6, -1

; Staged metadata that no descriptor uses, to queue behind the txpush
        txmeta v22, v22
        txmeta v22, v22
        txmeta v22, v22
        txmeta v22, v22
        txmeta v22, v22
        txmeta v22, v22
        txmeta v22, v22
        txmeta v22, v22
        bany m1, pass
        halt
