; Sends the sixteen jobs back whole: one rxpop of every lane, then one txpush
; with end kind 2, no FCS and a release through each lane's own frame
        li r1, 0x03FFFFFF
        li r2, 0x28000000
        vbcst.32 v20, r1
        vbcst.32 v21, r2
        vbcst.32 v22, r0
        rxpop v1
        vand.32 v2, v1, v20
        vor.32 v3, v2, v21
        txpush v3, v22
        halt
