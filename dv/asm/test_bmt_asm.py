#!/usr/bin/env python3
"""Assembler self-tests"""

import os
import random
import subprocess
import sys
import tempfile
import types

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import bmt_asm  # noqa: E402

results = []


def check(name, condition, reason):
    results.append((name, condition, reason))
    print(f"PASS {name}" if condition else f"FAIL {name}: {reason}", flush=True)


def syllable(text, pc=0):
    bundles = bmt_asm.assemble(f".org {pc}\n{text}\n") if pc else bmt_asm.assemble(text)
    bundle = bundles[pc]
    return [(bundle >> (32 * slot)) & 0xFFFFFFFF for slot in range(4)]


# Encodings worked out by hand from the field tables
HAND_ENCODINGS = [
    ("add r1, r2, r3", 0, 0, 0x04221800),
    ("maxu r31, r30, r29", 0, 0, 0x07FEE80D),
    ("beq.t r1, r2, 0", 6, 0, 0x4022FFFA),
    ("bany m3, 10", 0, 0, 0x5860000A),
    ("loopi 10, 5", 3, 0, 0x7400A002),
    ("loop r7, 100", 0, 0, 0x70070064),
    ("jal r31, 0", 1, 0, 0x67E07FFF),
    ("halt", 0, 0, 0x80000000),
    ("jr r5", 0, 0, 0x68050000),
    ("lui r1, 0x1234", 0, 0, 0x2C201234),
    ("vld v4, 64(r2), m1", 0, 1, 0x24822040),
    ("vst v1, -1(r3), m7", 0, 1, 0x2823FFFF),
    ("vsts v2, r3, v4, m5", 0, 1, 0x30432500),
    ("sh r6, -2(r7)", 0, 1, 0x1CC7FFFE),
    ("vxtr v3, v5, 64, 8, m2", 0, 1, 0x34654440),
    ("vins v31, v1, 127, 32, m7", 0, 1, 0x3BE1F07F),
    ("vxtr v0, v0, 0, 1", 0, 1, 0x34000080),
    ("lw r3, 4(r1)", 0, 1, 0x14610004),
    ("vadd.8 v1, v2, v3, m1", 0, 2, 0x04221900),
    ("vsrai.32 v5, v6, 31, m2", 0, 2, 0x08A6FA88),
    ("vcmp.leu.16 m7, v1, v2, m3", 0, 2, 0x0CE11345),
    ("vfshi v1, v2, v3, 63", 0, 2, 0x2422183F),
    ("mandn m1, m2, m3", 0, 2, 0x30221803),
    ("vext r9, v10, 15", 0, 2, 0x2D2A000F),
    ("mgetl r1, m7", 0, 2, 0x38270000),
    ("ccrc r4, r1, r2, ctx1", 0, 3, 0x04811014),
    ("csum.z r4, r1, r2, r3", 0, 3, 0x048110CA),
    ("cctx ctx0, 5, r1, r2", 0, 3, 0x08A11000),
    ("vcupd v1, v2, m1", 0, 3, 0x0C220100),
    ("vguard v3, r1, r2, r3, ctx2, 8", 0, 3, 0x106110E8),
    ("vguard v31, r31, r0, r4, ctx0, 15", 0, 3, 0x13FF010F),
    ("ccrcsum.z r30, r1, r2, r31, ctx3", 0, 3, 0x07C117FE),
    ("dbany m3, 10, 20", 0, 0, 0xA060A00A),
    ("dball.t m1, 0, 2", 5, 0, 0xA53FEFFB),
    ("dpop", 0, 0, 0xA8000000),
    ("rxpop v3, m2", 0, 1, 0x40600200),
    ("rxpop v31", 0, 1, 0x43E00000),
    ("rxstat v1, v2, m7", 0, 1, 0x44220700),
    ("rxmeta v4, v5, 1, m1", 0, 1, 0x48850101),
    ("rxmeta v4, v5, 0", 0, 1, 0x48850000),
    ("txseg v6, m3", 0, 1, 0x4C060300),
    ("txmeta v7, v8, m4", 0, 1, 0x50074400),
    ("txpush v9, v10, m5", 0, 1, 0x54095500),
]


def test_hand_encodings():
    for text, pc, slot, expected in HAND_ENCODINGS:
        words = syllable(text, pc)
        others = [w for i, w in enumerate(words) if i != slot]
        ok = words[slot] == expected and not any(others)
        check(f"asm_encode_{text.split()[0]}", ok, f"got {words}, expected {expected:#010x} in slot {slot}")


def test_bundle_routing():
    bundles = bmt_asm.assemble("csum r4, r1, r2, r3 | vadd.8 v1, v2, v3 | lw r3, 4(r1) | add r1, r2, r3\nnop\n")
    expected = (0x048110C8 << 96) | (0x04221800 << 64) | (0x14610004 << 32) | 0x04221800
    check("asm_bundle_routing", bundles == [expected, 0], f"got {[hex(b) for b in bundles]}")


def test_labels_and_directives():
    source = """
        .equ COUNT, 3
    top:
        loopi COUNT, last     ; body of two bundles
        addi r1, r1, 1
    last: addi r2, r2, 2
        .org 8
        jmp top
    """
    bundles = bmt_asm.assemble(source)
    ok = (len(bundles) == 9 and bundles[0] == 0x74003002 and all(b == 0 for b in bundles[3:8])
          and bundles[8] == (0x18 << 26) | 0x7FF8)
    check("asm_labels_org_equ", ok, f"got {[hex(b) for b in bundles]}")


def _run_li(syllables):
    value = 0
    for text in syllables:
        word = bmt_asm.encode_syllable(text, {}, 0)[1]
        op = word >> 26
        imm = word & 0xFFFF
        if op == 0x02:
            value = (bmt_asm._signed(imm, 16)) & 0xFFFFFFFF
        elif op == 0x04:
            value = (value if (word >> 16) & 31 else 0) | imm
        elif op == 0x0B:
            value = imm << 16
        else:
            return None
    return value


def test_li():
    for value in [0, 1, -1, 0x7FFF, -0x8000, 0x8000, 0xFFFF, 0x10000, 0x12340000,
                  0x12345678, 0xFFFFFFFF, 0x80000000, -0x80000000]:
        bundles = bmt_asm.assemble(f"li r7, {value}")
        syllables = [bmt_asm.disassemble(b) for b in bundles]
        got = _run_li(syllables)
        ok = got == value & 0xFFFFFFFF and len(bundles) == (1 if _fits_one(value) else 2)
        check(f"asm_li_{value}", ok, f"expanded to {syllables}")


def _fits_one(value):
    value &= 0xFFFFFFFF
    return value <= 0xFFFF or value >= 0xFFFF8000 or value & 0xFFFF == 0


def test_crcctx_expansion():
    # Stand in for the context library to check the expansion on its own
    fields = [(0x0123456789ABCDEF * (i + 1)) & (2**64 - 1) for i in range(16)]
    calls = []
    stand_in = types.ModuleType("bmt_crcctx")

    def context_fields(width, poly, reflect, init, xorout):
        calls.append((width, poly, reflect, init, xorout))
        return list(fields)

    stand_in.context_fields = context_fields
    saved = sys.modules.get("bmt_crcctx")
    sys.modules["bmt_crcctx"] = stand_in
    try:
        bundles = bmt_asm.assemble("crcctx ctx2, 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, 1, r5, r6")
    finally:
        if saved is None:
            del sys.modules["bmt_crcctx"]
        else:
            sys.modules["bmt_crcctx"] = saved
    registers = {5: 0, 6: 0}
    loaded = {}
    for bundle in bundles:
        text = bmt_asm.disassemble(bundle)
        word = bundle & 0xFFFFFFFF
        rd = (word >> 21) & 31
        if text.startswith("cctx"):
            command = bundle >> 96
            ok_regs = (command >> 16) & 31 == 5 and (command >> 11) & 31 == 6 and (command >> 4) & 3 == 2
            loaded[(command >> 21) & 15] = (registers[6] << 32) | registers[5] if ok_regs else None
        else:
            registers[rd] = _run_li([text]) if word >> 26 != 0x04 else registers[rd] | (word & 0xFFFF)
    ok = calls and set(calls) == {(32, 0x04C11DB7, True, 0xFFFFFFFF, 0xFFFFFFFF)} and loaded == dict(enumerate(fields))
    check("asm_crcctx_expansion", ok, f"calls {calls}, loaded {loaded}")


def _random_dma_text(rng, fmt, name):
    tag = f"t{rng.randrange(8)}"
    if fmt == "dma_block":
        return f"{name} {tag}, r{rng.randrange(32)}, r{rng.randrange(32)}, r{rng.randrange(32)}"
    if fmt == "dma_table":
        return f"{name} {tag}, r{rng.randrange(32)}, v{rng.randrange(32)}, v{rng.randrange(32)}, m{rng.randrange(8)}"
    return f"{name} r{rng.randrange(32)}, {tag}"


def _random_operand_text(rng, fmt, name, pc):
    if fmt in bmt_asm.DMA_FORMATS:
        return _random_dma_text(rng, fmt, name)
    r = lambda: f"r{rng.randrange(32)}"
    v = lambda: f"v{rng.randrange(32)}"
    m = lambda: f"m{rng.randrange(8)}"
    size = lambda: rng.choice(["8", "16", "32"])
    target = lambda: str(rng.randrange(4096))
    hint = lambda: rng.choice(["", ".t"])
    forms = {
        "alu": lambda: f"{name} {r()}, {r()}, {r()}",
        "imm_signed": lambda: f"{name} {r()}, {r()}, {rng.randrange(-0x8000, 0x8000)}",
        "imm_unsigned": lambda: f"{name} {r()}, {r()}, {rng.randrange(0x10000)}",
        "shift": lambda: f"{name} {r()}, {r()}, {rng.randrange(32)}",
        "lui": lambda: f"lui {r()}, {rng.randrange(0x10000)}",
        "branch": lambda: f"{name}{hint()} {r()}, {r()}, {target()}",
        "mask_branch": lambda: f"{name}{hint()} {m()}, {target()}",
        "div_branch": lambda: (f"{name}{hint()} {m()}, {(pc + rng.randrange(-1024, 1024)) % 4096}, "
                               f"{(pc + rng.randrange(-512, 512)) % 4096}"),
        "jmp": lambda: f"jmp {target()}",
        "jal": lambda: f"jal {r()}, {target()}",
        "loop": lambda: f"loop {r()}, {pc + rng.randrange(1, 4096 - pc)}",
        "loopi": lambda: f"loopi {rng.randrange(0x4000)}, {pc + rng.randrange(1, 4096 - pc)}",
        "none": lambda: name,
        "dst": lambda: f"{name} {r()}",
        "src": lambda: f"{name} {r()}",
        "exset": lambda: f"exset {m()}",
        "scalar_mem": lambda: f"{name} {r()}, {rng.randrange(-0x8000, 0x8000)}({r()})",
        "vector_mem": lambda: f"{name} {v()}, {rng.randrange(-0x1000, 0x1000)}({r()}), {m()}",
        "lane_mem": lambda: f"{name} {v()}, {r()}, {v()}, {m()}",
        "field": lambda: f"{name} {v()}, {v()}, {rng.randrange(128)}, {rng.randint(1, 32)}, {m()}",
        "vop": lambda: f"{name}.{size()} {v()}, {v()}, {v()}, {m()}",
        "vopi": lambda: f"{name}.{size()} {v()}, {v()}, {rng.randrange(32)}, {m()}",
        "vcmp": lambda: f"vcmp.{rng.choice(bmt_asm.COMPARE_FUNCTIONS)}.{size()} {m()}, {v()}, {v()}, {m()}",
        "vsel": lambda: f"vsel {v()}, {v()}, {v()}, {m()}",
        "vbcst": lambda: f"vbcst.{size()} {v()}, {r()}, {m()}",
        "vshuf": lambda: f"vshuf.{size()} {v()}, {v()}, {v()}, {m()}",
        "vcomp": lambda: f"vcomp.{size()} {v()}, {v()}, {m()}",
        "vfsh": lambda: f"vfsh {v()}, {v()}, {v()}, {r()}, {m()}",
        "vfshi": lambda: f"vfshi {v()}, {v()}, {v()}, {rng.randrange(64)}, {m()}",
        "viota": lambda: f"viota.{size()} {v()}, {m()}",
        "vext": lambda: f"vext {r()}, {v()}, {rng.randrange(16)}",
        "mlog": lambda: f"{name} {m()}, {m()}, {m()}",
        "mnot": lambda: f"mnot {m()}, {m()}",
        "msetl": lambda: f"msetl {m()}, {r()}",
        "mgetl": lambda: f"mgetl {r()}, {m()}",
        "ccrc": lambda: f"ccrc{rng.choice(['', '.z'])} {r()}, {r()}, {r()}, ctx{rng.randrange(4)}",
        "csum": lambda: f"csum{rng.choice(['', '.z'])} {r()}, {r()}, {r()}, {r()}",
        "ccrcsum": lambda: f"ccrcsum{rng.choice(['', '.z'])} {r()}, {r()}, {r()}, {r()}, ctx{rng.randrange(4)}",
        "cctx": lambda: f"cctx ctx{rng.randrange(4)}, {rng.randrange(16)}, {r()}, {r()}",
        "vcupd": lambda: f"vcupd {v()}, {v()}, {m()}",
        "vguard": lambda: f"vguard {v()}, {r()}, {r()}, {r()}, ctx{rng.randrange(4)}, {rng.randrange(16)}",
        "queue_pop": lambda: f"rxpop {v()}, {m()}",
        "queue_read": lambda: f"{name} {v()}, {v()}, {m()}",
        "queue_meta": lambda: f"rxmeta {v()}, {v()}, {rng.randrange(2)}, {m()}",
        "queue_stage": lambda: f"txseg {v()}, {m()}",
        "queue_pair": lambda: f"{name} {v()}, {v()}, {m()}",
    }
    return forms[fmt]()


def test_round_trip():
    rng = random.Random(1)
    by_slot = {slot: [(n, f) for n, (s, _, f, _) in bmt_asm.INSTRUCTIONS.items() if s == slot]
               for slot in range(4)}
    failures = []
    for name, (slot, _, fmt, _) in bmt_asm.INSTRUCTIONS.items():
        for _ in range(20):
            pc = rng.randrange(4095)
            text = _random_operand_text(rng, fmt, name, pc)
            parts = [text]
            for other in range(4):
                if other != slot and rng.random() < 0.5:
                    other_name, other_fmt = rng.choice(by_slot[other])
                    parts.append(_random_operand_text(rng, other_fmt, other_name, pc))
            rng.shuffle(parts)
            source = " | ".join(parts)
            first = bmt_asm.assemble(f".org {pc}\n{source}\n")[pc]
            text_back = bmt_asm.disassemble(first, pc)
            second = bmt_asm.assemble(f".org {pc}\n{text_back}\n")[pc]
            if first != second:
                failures.append(f"{source} -> {text_back}")
    check("asm_round_trip", not failures, f"{len(failures)} mismatches, first: {failures[:1]}")


def test_unknown_encodings():
    cases = [(0, 0x04000000 | 14), (0, 0x3F << 26), (1, 0x0D << 26), (1, (0x0E << 26) | (33 << 7)),
             (1, (0x0D << 26) | (63 << 7) | 5), (2, (0x01 << 26) | 13),
             (2, (0x01 << 26) | (3 << 6)), (2, (0x03 << 26) | 6), (2, (0x0C << 26) | 5),
             (3, 0x04000000), (3, 0x05 << 26), (1, 0x16 << 26), (1, 0x17 << 26)]
    failures = []
    for slot, word in cases:
        try:
            bmt_asm.disassemble(word << (32 * slot))
            failures.append(f"slot {slot} {word:#010x}")
        except ValueError:
            pass
    check("asm_disassemble_rejects_unknown", not failures, f"decoded {failures}")


def _joins(source):
    """Assembles source and returns {label: join PC} for every labelled divergent branch"""
    assembler = bmt_asm._Assembler("<joins>")
    bundles = assembler.run(source)
    joins = {}
    for name, pc in assembler.symbols.items():
        word = bundles[pc] & 0xFFFFFFFF if pc < len(bundles) else 0
        if word >> 26 in (0x28, 0x29):
            joins[name] = (pc + bmt_asm._signed((word >> 11) & 0x3FF, 10)) % 4096
    return joins, assembler.symbols


# Programs with the join each labelled branch must get
JOIN_CASES = [
    ("nested_if_else", """
    outer:  dbany m1, then
            addi r1, r1, 1
            jmp done
    then:
    inner:  dbany m2, yes
            addi r2, r2, 1
            jmp done
    yes:    addi r3, r3, 1
    done:   halt
    """, {"outer": "done", "inner": "done"}),
    ("if_inside_then", """
    outer:  dball m1, skip
    inner:  dbany m2, other
            addi r1, r1, 1
            jmp merge
    other:  addi r2, r2, 1
    merge:  addi r3, r3, 1
    skip:   halt
    """, {"outer": "skip", "inner": "merge"}),
    ("target_is_join", """
    branch: dbany.t m1, after
            addi r1, r1, 1
            addi r2, r2, 1
    after:  halt
    """, {"branch": "after"}),
    ("fall_through_is_join", """
    branch: dbany m1, away
    after:  halt
    away:   addi r1, r1, 1
            jmp after
    """, {"branch": "after"}),
    ("both_targets_equal", """
    branch: dbany m1, next
    next:   halt
    """, {"branch": "next"}),
    ("loop_divergent_exit", """
    head:   vcmp.eq.32 m1, v1, v2
    leave:  dbany m1, out
            vaddi.32 v1, v1, 1
            jmp head
    out:    halt
    """, {"leave": "out"}),
    ("loop_divergent_back_edge", """
    head:   vaddi.32 v1, v1, 1
            vcmp.ltu.32 m1, v1, v2
    back:   dball m1, head
    out:    halt
    """, {"back": "out"}),
    ("loop_exit_inside_if", """
    outer:  dbany m3, then
            addi r1, r1, 1
            jmp done
    then:
    head:   vcmp.eq.32 m1, v1, v2
    leave:  dbany m1, done
            vaddi.32 v1, v1, 1
            jmp head
    done:   halt
    """, {"outer": "done", "leave": "done"}),
    ("if_else_in_hardware_loop", """
            loopi 4, last
    branch: dbany m1, then
            addi r1, r1, 1
            jmp last
    then:   addi r2, r2, 1
    last:   addi r3, r3, 1
            halt
    """, {"branch": "last"}),
    ("hardware_loop_in_path", """
    branch: dbany m1, then
            loop r5, last
            addi r1, r1, 1
    last:   addi r2, r2, 1
            jmp done
    then:   addi r3, r3, 1
    done:   halt
    """, {"branch": "done"}),
    ("branch_in_loop_with_zero_skip", """
            li r5, 3
    branch: dball m1, then
            loopi 0, last
    last:   addi r2, r2, 1
    then:   halt
    """, {"branch": "then"}),
    ("scalar_branches_in_paths", """
    branch: dbany m1, then
            beq r1, r2, skip
            addi r1, r1, 1
    skip:   jmp done
    then:   bany m2, done
            addi r3, r3, 1
    done:   halt
    """, {"branch": "done"}),
    ("call_returns_to_next", """
    branch: dbany m1, then
            jal r31, helper
            jmp done
    then:   addi r3, r3, 1
    done:   halt
    helper: addi r4, r4, 1
            jr r31
    """, {"branch": "done"}),
    ("spin_path_ignored", """
    branch: dbany m1, spin
            addi r1, r1, 1
            halt
    spin:   jmp spin
    """, {"branch": 1}),
    ("label_override", """
    branch: dbany m1, then, late
            addi r1, r1, 1
            jmp done
    then:   addi r2, r2, 1
    done:   addi r3, r3, 1
    late:   halt
    """, {"branch": "late"}),
    ("eight_deep", "".join(f"d{level}: dbany m{level % 7 + 1}, s{level}\n" for level in range(8))
        + "".join(f"s{level}: addi r{level + 1}, r{level + 1}, 1\n" for level in reversed(range(8)))
        + "        halt\n",
        {f"d{level}": f"s{level}" for level in range(8)}),
]


def test_divergent_joins():
    for case, source, expected in JOIN_CASES:
        try:
            joins, symbols = _joins(source)
        except bmt_asm.AsmError as error:
            check(f"asm_join_{case}", False, str(error))
            continue
        want = {name: symbols[target] if isinstance(target, str) else target for name, target in expected.items()}
        got = {name: joins.get(name) for name in expected}
        check(f"asm_join_{case}", got == want, f"joins {got}, expected {want}")


ERROR_CASES = [
    ("join_only_at_halt", "dbany m1, fail\nnop\nhalt\nfail: halt", 1, "meet only at the program end"),
    ("join_only_at_end", "dbany m1, other\nnop\njmp 5\nother: jmp 5\nnop", 1, "meet only at the program end"),
    ("join_only_at_jr", "dbany m1, other\njr r1\nother: jr r2", 1, "meet only at the program end"),
    ("join_no_path_to_end", "dbany m1, b\na: jmp a\nb: jmp b", 1, "no path"),
    ("join_too_far", "dbany m1, far\njmp far\n.org 600\nfar: halt", 1, "does not fit 10 bits"),
    ("join_override_too_far", "dbany m1, 2, 600\nnop\nhalt", 1, "join offset 600"),
    ("div_target_too_far", "dbany m1, 1500, 1", 1, "target offset 1500"),
    ("div_operand_count", "dbany m1", 1, "expected 2 to 3 operands"),

    ("operand_count", "add r1, r2", 1, "expected 3 operands"),
    ("undefined_label", "nop\nbeq r1, r2, nowhere", 2, "undefined symbol"),
    ("missing_size", "vadd v1, v2, v3", 1, "size suffix"),
    ("slot_taken", "add r1, r2, r3 | sub r4, r5, r6", 1, "slot 0"),
    ("loop_end_next_bundle_accepted", "loopi 3, here\nhere: nop", None, None),
    ("loop_end_zero", "here: loopi 3, here", 1, "loop end offset"),
    ("signed_range", "addi r1, r2, 40000", 1, "outside"),
    ("unsigned_range", "andi r1, r2, -1", 1, "outside"),
    ("label_twice", "x: nop\nx: nop", 2, "already defined"),
    ("li_shares_line", "li r1, 0x12345678 | lw r2, 0(r3)", 1, "must stand alone"),
    ("vector_immediate_range", "vaddi.8 v1, v2, 32", 1, "outside"),
    ("target_range", "jmp 4096", 1, "outside the instruction memory"),
    ("org_backwards", "nop\n.org 0", 2, "behind"),
    ("register_number", "add r32, r1, r2", 1, "no register"),
    ("suffix_not_taken", "halt.z", 1, "no suffix"),
    ("branch_suffix", "beq.x r1, r2, 0", 1, ".t"),
    ("vector_offset_range", "vld v1, 4096(r2)", 1, "outside"),
    ("equ_after_use", "li r1, N\n.equ N, 0x123456", 2, "changed size"),
    ("crcctx_scratch", "crcctx ctx0, 32, 0x04C11DB7, 0, 0, 1, r5, r5", 1, "scratch"),
    ("register_as_label", "m1: nop", 1, "register name"),
    ("unknown_mnemonic", "frob r1", 1, "unknown mnemonic"),
    ("field_width_zero", "vxtr v1, v2, 0, 0", 1, "outside 1 to 32"),
    ("field_width_33", "vins v1, v2, 0, 33, m1", 1, "outside 1 to 32"),
    ("field_position", "vxtr v1, v2, 128, 8", 1, "outside 0 to 127"),
    ("field_base_scalar", "vxtr v1, r2, 0, 8", 1, "expected a v register"),
    ("rxmeta_half", "rxmeta v1, v2, 2", 1, "outside 0 to 1"),
    ("rxpop_scalar", "rxpop r1", 1, "expected a v register"),
    ("txpush_operands", "txpush v1", 1, "expected 2 to 3 operands"),
]


def test_errors():
    for case, source, line, fragment in ERROR_CASES:
        name = f"asm_error_{case}"
        try:
            bmt_asm.assemble(source, "case.s")
            check(name, line is None, "assembled without an error")
        except bmt_asm.AsmError as error:
            ok = line is not None and error.line == line and fragment in error.reason
            ok = ok and str(error).startswith(f"case.s:{line}: error:")
            check(name, ok, f"got '{error}'")


def test_command_line():
    script = os.path.join(os.path.dirname(os.path.abspath(__file__)), "bmt_asm.py")
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "prog.s")
        output = os.path.join(folder, "prog.hex")
        with open(source, "w", encoding="utf-8") as handle:
            handle.write("add r1, r2, r3\nhalt | lw r3, 4(r1)\n")
        run = subprocess.run([sys.executable, script, source, "-o", output], capture_output=True, text=True)
        with open(output, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
        ok = run.returncode == 0 and lines == ["00000000000000000000000004221800",
                                               "00000000000000001461000480000000"]
        check("asm_command_line", ok, f"rc {run.returncode}, lines {lines}")
        with open(source, "w", encoding="utf-8") as handle:
            handle.write("nop\nadd r1\n")
        run = subprocess.run([sys.executable, script, source, "-o", output], capture_output=True, text=True)
        ok = run.returncode != 0 and f"{source}:2: error:" in run.stderr
        check("asm_command_line_error", ok, f"rc {run.returncode}, stderr {run.stderr.strip()}")


# DMA command encodings worked out by hand from the field table, and operand errors
DMA_ENCODINGS = [
    ("dmrd t3, r2, r4, r5", 0x60022143),
    ("dmwr t7, r30, r1, r31", 0x641E0FC7),
    ("dmtrd t0, r2, v1, v2, m3", 0x68020898),
    ("dmtwr t5, r31, v31, v0", 0x6C1FF805),
    ("dmwait r9, t6", 0x71200006),
    ("dmwait r31, t0", 0x73E00000),
]

DMA_ERRORS = [
    ("dma_tag_range", "dmrd t8, r2, r4, r5", "tag t0 to t7"),
    ("dma_tag_register", "dmwait r1, r2", "tag t0 to t7"),
    ("dma_table_scalar_offsets", "dmtrd t1, r2, r3, v2", "expected a v register"),
    ("dma_block_vector", "dmwr t1, r2, v3, r4", "expected a r register"),
    ("dma_operand_count", "dmrd t1, r2, r3", "expected 4 operands"),
]


def test_dma_commands():
    failures = []
    for text, expected in DMA_ENCODINGS:
        words = syllable(text)
        if words[1] != expected or any(w for i, w in enumerate(words) if i != 1):
            failures.append(f"{text}: {[hex(w) for w in words]}, expected {expected:#010x} in slot 1")
        elif bmt_asm.assemble(bmt_asm.disassemble(expected << 32))[0] >> 32 != expected:
            failures.append(f"{text}: disassembles to {bmt_asm.disassemble(expected << 32)}")
    check("asm_dma_encodings", not failures, "; ".join(failures))
    for case, source, fragment in DMA_ERRORS:
        try:
            bmt_asm.assemble(source, "case.s")
            check(f"asm_error_{case}", False, "assembled without an error")
        except bmt_asm.AsmError as error:
            check(f"asm_error_{case}", error.line == 1 and fragment in error.reason, f"got '{error}'")
    reserved = [(0x1D + index) << 26 for index in range(3)]
    decoded = []
    for word in reserved:
        try:
            decoded.append(bmt_asm.disassemble(word << 32))
        except ValueError:
            pass
    check("asm_dma_reserved_rejected", not decoded, f"decoded {decoded}")


def main():
    print("Running assembler self-tests", flush=True)
    for test in (test_hand_encodings, test_bundle_routing, test_labels_and_directives, test_li,
                 test_crcctx_expansion, test_round_trip, test_unknown_encodings, test_divergent_joins,
                 test_errors, test_command_line, test_dma_commands):
        try:
            test()
        except Exception as error:  # a crash is a failure of that test
            check(test.__name__, False, f"raised {type(error).__name__}: {error}")
    failed = sum(1 for _, ok, _ in results if not ok)
    print(f"assembler: {len(results) - failed} passed, {failed} failed", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
