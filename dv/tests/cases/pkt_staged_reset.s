; Staged segments and metadata across a core reset. The first run stages
; both words on lanes 0 to 3, sends lane 0 with them and its frame's
; release, marks the word at 0x2000 and halts. After the core reset the
; program runs again from PC 0, stages a new segment on lane 1, new
; metadata on lane 2 and both on lane 3, and sends lanes 0 to 3 with end
; kind 3 and both staged words, naming the first frame after the reset.
;! frames_before_reset 1
;! frame 100 meta=0x1110
;! frame 90 meta=0x2220
;! data 0x1000 0x400 random
;! data 0x2000 64 zero
;! check 0x2000 64
;! data 0x400 64 words:0x00B41003,0x01181101,0x00841205,0x01681302
;! data 0x440 64 words:0xA0A0A0A0,0xA1A1A1A1,0xA2A2A2A2,0xA3A3A3A3
;! data 0x480 64 words:0xB0B0B0B0,0xB1B1B1B1,0xB2B2B2B2,0xB3B3B3B3
;! data 0x4C0 64 words:0,0x00501381,0,0x00FC13C1
;! data 0x500 64 words:0,0,0xC2C2C2C2,0xC3C3C3C3
;! data 0x540 64 words:0,0,0xD2D2D2D2,0xD3D3D3D3
;! data 0x580 64 words:0,0,0,0x20000000
        li r6, 0x2000
        lw r4, 0(r6)
        li r1, 0x03FFFFFF
        vbcst.32 v20, r1
        li r2, 0xDC000000
        vbcst.32 v21, r2
        vbcst.32 v14, r0
        li r3, 0xF
        msetl m1, r3
        li r3, 0x1
        msetl m2, r3
        bne r4, r0, again

; stage lanes 0 to 3, then send lane 0 with both words and release its frame
        vld v10, 0x400(r0)
        vld v11, 0x440(r0)
        vld v12, 0x480(r0)
        txseg v10, m1
        txmeta v11, v12, m1
first:  rxpop v1, m2
        vext r5, v1, 0
        beq r5, r0, first
        li r7, 0x20000000
        vbcst.32 v15, r7
        vbcst.32 v2, r5
        vand.32 v13, v2, v20
        vor.32 v13, v13, v21
        vor.32 v13, v13, v15
        txpush v13, v14, m2
        li r5, 0x1
        sw r5, 0(r6)
        halt

; restage part of lanes 1 to 3, then send lanes 0 to 3 and release on lane 3
again:  vld v10, 0x4C0(r0)
        vld v11, 0x500(r0)
        vld v12, 0x540(r0)
        vld v15, 0x580(r0)
        li r7, 0xA
        msetl m3, r7
        li r8, 0xC
        msetl m4, r8
        txseg v10, m3
        txmeta v11, v12, m4
second: rxpop v1, m2
        vext r5, v1, 0
        beq r5, r0, second
        vbcst.32 v2, r5
        vand.32 v13, v2, v20
        vor.32 v13, v13, v21
        vor.32 v13, v13, v15
        txpush v13, v14, m1
        halt
