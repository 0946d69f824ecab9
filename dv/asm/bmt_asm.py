#!/usr/bin/env python3
"""Bundle assembler"""

import argparse
import os
import re
import sys

NUM_SLOTS = 4
IMEM_BUNDLES = 4096
PC_MASK = IMEM_BUNDLES - 1

SIZE_CODES = {"8": 0, "16": 1, "32": 2}
SIZE_NAMES = {code: name for name, code in SIZE_CODES.items()}


class AsmError(Exception):
    def __init__(self, filename, line, reason):
        super().__init__(f"{filename}:{line}: error: {reason}")
        self.filename = filename
        self.line = line
        self.reason = reason


class OperandError(Exception):
    pass


# Instruction table: mnemonic -> (slot, op, format, function code)
ALU_FUNCTIONS = ["add", "sub", "and", "or", "xor", "sll", "srl", "sra",
                 "slt", "sltu", "min", "max", "minu", "maxu"]
VECTOR_FUNCTIONS = ["add", "sub", "and", "or", "xor", "andn", "sll", "srl",
                    "sra", "min", "max", "minu", "maxu"]
COMPARE_FUNCTIONS = ["eq", "ne", "lt", "le", "ltu", "leu"]
MASK_FUNCTIONS = ["and", "or", "xor", "andn", "not"]
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]

INSTRUCTIONS = {}


def _define(name, slot, op, fmt, fn=0):
    assert name not in INSTRUCTIONS, name
    INSTRUCTIONS[name] = (slot, op, fmt, fn)


def _build_table():
    for fn, name in enumerate(ALU_FUNCTIONS):
        _define(name, 0, 0x01, "alu", fn)
    _define("addi", 0, 0x02, "imm_signed")
    _define("andi", 0, 0x03, "imm_unsigned")
    _define("ori", 0, 0x04, "imm_unsigned")
    _define("xori", 0, 0x05, "imm_unsigned")
    _define("slli", 0, 0x06, "shift")
    _define("srli", 0, 0x07, "shift")
    _define("srai", 0, 0x08, "shift")
    _define("slti", 0, 0x09, "imm_signed")
    _define("sltiu", 0, 0x0A, "imm_signed")
    _define("lui", 0, 0x0B, "lui")
    for index, name in enumerate(BRANCHES):
        _define(name, 0, 0x10 + index, "branch")
    _define("bany", 0, 0x16, "mask_branch")
    _define("ball", 0, 0x17, "mask_branch")
    _define("jmp", 0, 0x18, "jmp")
    _define("jal", 0, 0x19, "jal")
    _define("jr", 0, 0x1A, "src")
    _define("loop", 0, 0x1C, "loop")
    _define("loopi", 0, 0x1D, "loopi")
    _define("lbrk", 0, 0x1E, "none")
    _define("halt", 0, 0x20, "none")
    _define("dbrd", 0, 0x21, "dst")
    _define("dbclr", 0, 0x22, "src")
    _define("dbset", 0, 0x23, "src")
    _define("exset", 0, 0x24, "exset")
    _define("exget", 0, 0x25, "dst")
    _define("exsetr", 0, 0x26, "src")
    _define("dbany", 0, 0x28, "div_branch")
    _define("dball", 0, 0x29, "div_branch")
    _define("dpop", 0, 0x2A, "none")

    for index, name in enumerate(["lb", "lbu", "lh", "lhu", "lw", "sb", "sh", "sw"]):
        _define(name, 1, 0x01 + index, "scalar_mem")
    _define("vld", 1, 0x09, "vector_mem")
    _define("vst", 1, 0x0A, "vector_mem")
    _define("vldg", 1, 0x0B, "lane_mem")
    _define("vsts", 1, 0x0C, "lane_mem")
    _define("vxtr", 1, 0x0D, "field")
    _define("vins", 1, 0x0E, "field")

    # Packet queue
    _define("rxpop", 1, 0x10, "queue_pop")
    _define("rxstat", 1, 0x11, "queue_read")
    _define("rxmeta", 1, 0x12, "queue_meta")
    _define("txseg", 1, 0x13, "queue_stage")
    _define("txmeta", 1, 0x14, "queue_pair")
    _define("txpush", 1, 0x15, "queue_pair")

    for fn, name in enumerate(VECTOR_FUNCTIONS):
        _define("v" + name, 2, 0x01, "vop", fn)
        _define("v" + name + "i", 2, 0x02, "vopi", fn)
    _define("vcmp", 2, 0x03, "vcmp")
    _define("vsel", 2, 0x04, "vsel")
    _define("vbcst", 2, 0x05, "vbcst")
    _define("vshuf", 2, 0x06, "vshuf")
    _define("vcomp", 2, 0x07, "vcomp")
    _define("vfsh", 2, 0x08, "vfsh")
    _define("vfshi", 2, 0x09, "vfshi")
    _define("viota", 2, 0x0A, "viota")
    _define("vext", 2, 0x0B, "vext")
    for fn, name in enumerate(MASK_FUNCTIONS):
        _define("m" + name, 2, 0x0C, "mnot" if name == "not" else "mlog", fn)
    _define("msetl", 2, 0x0D, "msetl")
    _define("mgetl", 2, 0x0E, "mgetl")

    _define("ccrc", 3, 0x01, "ccrc")
    _define("csum", 3, 0x01, "csum")
    _define("ccrcsum", 3, 0x01, "ccrcsum")
    _define("cctx", 3, 0x02, "cctx")
    _define("vcupd", 3, 0x03, "vcupd")
    _define("vguard", 3, 0x04, "vguard")


_build_table()

SIZED_FORMATS = {"vop", "vopi", "vcmp", "vbcst", "vshuf", "vcomp", "viota"}
HINTED_FORMATS = {"branch", "mask_branch", "div_branch"}
DIVERGENT = {"dbany", "dball"}
ZERO_OPTION = {"ccrc", "csum", "ccrcsum"}
PSEUDO = {"li", "mov", "crcctx"}
REGISTER_PATTERN = re.compile(r"^([rvm])(\d+)$")
SYMBOL_PATTERN = re.compile(r"^[A-Za-z_.][A-Za-z0-9_.]*$")
REGISTER_COUNTS = {"r": 32, "v": 32, "m": 8}


def _field(value, high, low):
    width = high - low + 1
    assert 0 <= value < (1 << width), (value, high, low)
    return value << low


def _is_register_name(text):
    match = REGISTER_PATTERN.match(text.lower())
    return bool(match) and int(match.group(2)) < REGISTER_COUNTS[match.group(1)]


# Operand parsing
class _Operands:
    def __init__(self, items, symbols, pc, final):
        self.items = items
        self.symbols = symbols
        self.pc = pc
        self.final = final

    def count(self, low, high=None):
        high = low if high is None else high
        if not low <= len(self.items) <= high:
            want = str(low) if low == high else f"{low} to {high}"
            raise OperandError(f"expected {want} operands, got {len(self.items)}")

    def register(self, index, kind):
        text = self.items[index].strip().lower()
        match = REGISTER_PATTERN.match(text)
        if not match or match.group(1) != kind:
            raise OperandError(f"operand {index + 1}: expected a {kind} register, got '{self.items[index]}'")
        number = int(match.group(2))
        if number >= REGISTER_COUNTS[kind]:
            raise OperandError(f"operand {index + 1}: no register {text}")
        return number

    def mask(self, index):
        if index >= len(self.items):
            return 0
        return self.register(index, "m")

    def context(self, index):
        text = self.items[index].strip().lower()
        match = re.match(r"^ctx([0-3])$", text)
        if not match:
            raise OperandError(f"operand {index + 1}: expected ctx0 to ctx3, got '{self.items[index]}'")
        return int(match.group(1))

    def value(self, index):
        return evaluate(self.items[index], self.symbols, self.final)

    def immediate(self, index, low, high):
        value = self.value(index)
        if not low <= value <= high:
            raise OperandError(f"operand {index + 1}: {value} is outside {low} to {high}")
        return value

    def target(self, index):
        text = self.items[index].strip()
        value = self.value(index)
        if self.final and not 0 <= value < IMEM_BUNDLES:
            raise OperandError(f"target {text} = {value} is outside the instruction memory")
        return value

    def memory(self, index):
        match = re.match(r"^(.*)\((.*)\)$", self.items[index].strip())
        if not match:
            raise OperandError(f"operand {index + 1}: expected offset(register), got '{self.items[index]}'")
        offset_text = match.group(1).strip() or "0"
        inner = _Operands([offset_text, match.group(2)], self.symbols, self.pc, self.final)
        return inner, inner.register(1, "r")


def parse_number(text):
    text = text.strip()
    negative = text.startswith("-")
    body = text[1:].strip() if negative else text
    if re.fullmatch(r"0[xX][0-9a-fA-F]+", body):
        value = int(body, 16)
    elif re.fullmatch(r"[0-9]+", body):
        value = int(body, 10)
    else:
        return None
    return -value if negative else value


def evaluate(text, symbols, final):
    text = text.strip()
    number = parse_number(text)
    if number is not None:
        return number
    negative = text.startswith("-")
    name = text[1:].strip() if negative else text
    if not SYMBOL_PATTERN.match(name) or _is_register_name(name):
        raise OperandError(f"cannot read '{text}' as a number or symbol")
    if name in symbols:
        value = symbols[name]
    elif final:
        raise OperandError(f"undefined symbol '{name}'")
    else:
        # Forward references can only be labels, which are bundle numbers
        value = 0
    return -value if negative else value


# Syllable encoders
def _encode_alu(ops, op, fn, _):
    ops.count(3)
    return (_field(op, 31, 26) | _field(ops.register(0, "r"), 25, 21)
            | _field(ops.register(1, "r"), 20, 16) | _field(ops.register(2, "r"), 15, 11) | fn)


def _encode_reg_imm(ops, op, low, high):
    ops.count(3)
    imm = ops.immediate(2, low, high) & 0xFFFF
    return (_field(op, 31, 26) | _field(ops.register(0, "r"), 25, 21)
            | _field(ops.register(1, "r"), 20, 16) | imm)


def _encode_imm_signed(ops, op, fn, _):
    return _encode_reg_imm(ops, op, -0x8000, 0x7FFF)


def _encode_imm_unsigned(ops, op, fn, _):
    return _encode_reg_imm(ops, op, 0, 0xFFFF)


def _encode_shift(ops, op, fn, _):
    return _encode_reg_imm(ops, op, 0, 31)


def _encode_lui(ops, op, fn, _):
    ops.count(2)
    return _field(op, 31, 26) | _field(ops.register(0, "r"), 25, 21) | ops.immediate(1, 0, 0xFFFF)


def _branch_offset(ops, index):
    target = ops.target(index)
    offset = target - ops.pc
    if not -0x4000 <= offset <= 0x3FFF:
        raise OperandError(f"branch offset {offset} does not fit 15 bits")
    return offset & 0x7FFF


def _encode_branch(ops, op, fn, hint):
    ops.count(3)
    return (_field(op, 31, 26) | _field(ops.register(0, "r"), 25, 21)
            | _field(ops.register(1, "r"), 20, 16) | _field(hint, 15, 15) | _branch_offset(ops, 2))


def _encode_mask_branch(ops, op, fn, hint):
    ops.count(2)
    return (_field(op, 31, 26) | _field(ops.register(0, "m"), 23, 21)
            | _field(hint, 15, 15) | _branch_offset(ops, 1))


def _short_offset(ops, index, bits, what):
    value = ops.target(index)
    offset = ((value - ops.pc + IMEM_BUNDLES // 2) % IMEM_BUNDLES) - IMEM_BUNDLES // 2
    limit = 1 << (bits - 1)
    if ops.final and not -limit <= offset < limit:
        raise OperandError(f"{what} offset {offset} does not fit {bits} bits ({-limit} to {limit - 1})")
    return offset & ((1 << bits) - 1)


def _encode_div_branch(ops, op, fn, hint):
    ops.count(2, 3)
    join = _short_offset(ops, 2, 10, "join") if len(ops.items) == 3 else 0
    return (_field(op, 31, 26) | _field(hint, 24, 24) | _field(ops.register(0, "m"), 23, 21)
            | _field(join, 20, 11) | _short_offset(ops, 1, 11, "target"))


def _encode_jmp(ops, op, fn, _):
    ops.count(1)
    return _field(op, 31, 26) | _branch_offset(ops, 0)


def _encode_jal(ops, op, fn, _):
    ops.count(2)
    return _field(op, 31, 26) | _field(ops.register(0, "r"), 25, 21) | _branch_offset(ops, 1)


def _loop_end(ops, index):
    end = ops.target(index)
    offset = end - ops.pc
    if ops.final and not 1 <= offset <= 0xFFF:
        raise OperandError(f"loop end offset {offset} is outside 1 to 4095")
    return offset & 0xFFF


def _encode_loop(ops, op, fn, _):
    ops.count(2)
    return _field(op, 31, 26) | _field(ops.register(0, "r"), 20, 16) | _loop_end(ops, 1)


def _encode_loopi(ops, op, fn, _):
    ops.count(2)
    return _field(op, 31, 26) | _field(ops.immediate(0, 0, 0x3FFF), 25, 12) | _loop_end(ops, 1)


def _encode_none(ops, op, fn, _):
    ops.count(0)
    return _field(op, 31, 26)


def _encode_dst(ops, op, fn, _):
    ops.count(1)
    return _field(op, 31, 26) | _field(ops.register(0, "r"), 25, 21)


def _encode_src(ops, op, fn, _):
    ops.count(1)
    return _field(op, 31, 26) | _field(ops.register(0, "r"), 20, 16)


def _encode_exset(ops, op, fn, _):
    ops.count(1)
    return _field(op, 31, 26) | _field(ops.register(0, "m"), 23, 21)


def _encode_scalar_mem(ops, op, fn, _):
    ops.count(2)
    inner, base = ops.memory(1)
    imm = inner.immediate(0, -0x8000, 0x7FFF) & 0xFFFF
    return (_field(op, 31, 26) | _field(ops.register(0, "r"), 25, 21) | _field(base, 20, 16) | imm)


def _encode_vector_mem(ops, op, fn, _):
    ops.count(2, 3)
    inner, base = ops.memory(1)
    imm = inner.immediate(0, -0x1000, 0xFFF) & 0x1FFF
    return (_field(op, 31, 26) | _field(ops.register(0, "v"), 25, 21) | _field(base, 20, 16)
            | _field(ops.mask(2), 15, 13) | imm)


def _encode_lane_mem(ops, op, fn, _):
    ops.count(3, 4)
    return (_field(op, 31, 26) | _field(ops.register(0, "v"), 25, 21)
            | _field(ops.register(1, "r"), 20, 16) | _field(ops.register(2, "v"), 15, 11)
            | _field(ops.mask(3), 10, 8))


def _encode_field(ops, op, fn, _):
    ops.count(4, 5)
    return (_field(op, 31, 26) | _field(ops.register(0, "v"), 25, 21) | _field(ops.register(1, "v"), 20, 16)
            | _field(ops.mask(4), 15, 13) | _field(ops.immediate(3, 1, 32), 12, 7)
            | _field(ops.immediate(2, 0, 127), 6, 0))


def _slot2(op, vd=0, va=0, vb=0, mk=0, size=0, fn=0):
    return (_field(op, 31, 26) | _field(vd, 25, 21) | _field(va, 20, 16) | _field(vb, 15, 11)
            | _field(mk, 10, 8) | _field(size, 7, 6) | _field(fn, 5, 0))


def _encode_vop(ops, op, fn, size):
    ops.count(3, 4)
    return _slot2(op, ops.register(0, "v"), ops.register(1, "v"), ops.register(2, "v"),
                  ops.mask(3), size, fn)


def _encode_vopi(ops, op, fn, size):
    ops.count(3, 4)
    return _slot2(op, ops.register(0, "v"), ops.register(1, "v"), ops.immediate(2, 0, 31),
                  ops.mask(3), size, fn)


def _encode_vcmp(ops, op, fn, size):
    ops.count(3, 4)
    return (_slot2(op, 0, ops.register(1, "v"), ops.register(2, "v"), ops.mask(3), size, fn)
            | _field(ops.register(0, "m"), 23, 21))


def _encode_vsel(ops, op, fn, size):
    ops.count(3, 4)
    return _slot2(op, ops.register(0, "v"), ops.register(1, "v"), ops.register(2, "v"), ops.mask(3))


def _encode_vbcst(ops, op, fn, size):
    ops.count(2, 3)
    return _slot2(op, ops.register(0, "v"), ops.register(1, "r"), 0, ops.mask(2), size)


def _encode_vcomp(ops, op, fn, size):
    ops.count(2, 3)
    return _slot2(op, ops.register(0, "v"), ops.register(1, "v"), 0, ops.mask(2), size)


def _encode_vfsh(ops, op, fn, size):
    ops.count(4, 5)
    return _slot2(op, ops.register(0, "v"), ops.register(1, "v"), ops.register(2, "v"),
                  ops.mask(4), 0, ops.register(3, "r"))


def _encode_vfshi(ops, op, fn, size):
    ops.count(4, 5)
    return _slot2(op, ops.register(0, "v"), ops.register(1, "v"), ops.register(2, "v"),
                  ops.mask(4), 0, ops.immediate(3, 0, 63))


def _encode_viota(ops, op, fn, size):
    ops.count(1, 2)
    return _slot2(op, ops.register(0, "v"), 0, 0, ops.mask(1), size)


def _encode_vext(ops, op, fn, size):
    ops.count(3)
    return _slot2(op, ops.register(0, "r"), ops.register(1, "v"), 0, 0, 0, ops.immediate(2, 0, 15))


def _mask_syllable(op, md, ma, mb, fn):
    return (_field(op, 31, 26) | _field(md, 23, 21) | _field(ma, 18, 16) | _field(mb, 13, 11)
            | _field(fn, 5, 0))


def _encode_mlog(ops, op, fn, size):
    ops.count(3)
    return _mask_syllable(op, ops.register(0, "m"), ops.register(1, "m"), ops.register(2, "m"), fn)


def _encode_mnot(ops, op, fn, size):
    ops.count(2)
    return _mask_syllable(op, ops.register(0, "m"), ops.register(1, "m"), 0, fn)


def _encode_msetl(ops, op, fn, size):
    ops.count(2)
    return _field(op, 31, 26) | _field(ops.register(0, "m"), 23, 21) | _field(ops.register(1, "r"), 20, 16)


def _encode_mgetl(ops, op, fn, size):
    ops.count(2)
    return _field(op, 31, 26) | _field(ops.register(0, "r"), 25, 21) | _field(ops.register(1, "m"), 18, 16)


def _command(op, rd, ra, rb, rc, ctx, mode, zero):
    return (_field(op, 31, 26) | _field(rd, 25, 21) | _field(ra, 20, 16) | _field(rb, 15, 11)
            | _field(rc, 10, 6) | _field(ctx, 5, 4) | _field(mode, 3, 2) | _field(zero, 1, 1))


def _encode_ccrc(ops, op, fn, zero):
    ops.count(4)
    return _command(op, ops.register(0, "r"), ops.register(1, "r"), ops.register(2, "r"), 0,
                    ops.context(3), 1, zero)


def _encode_csum(ops, op, fn, zero):
    ops.count(4)
    return _command(op, ops.register(0, "r"), ops.register(1, "r"), ops.register(2, "r"),
                    ops.register(3, "r"), 0, 2, zero)


def _encode_ccrcsum(ops, op, fn, zero):
    ops.count(5)
    return _command(op, ops.register(0, "r"), ops.register(1, "r"), ops.register(2, "r"),
                    ops.register(3, "r"), ops.context(4), 3, zero)


def _encode_cctx(ops, op, fn, _):
    ops.count(4)
    return (_field(op, 31, 26) | _field(ops.immediate(1, 0, 15), 24, 21)
            | _field(ops.register(2, "r"), 20, 16) | _field(ops.register(3, "r"), 15, 11)
            | _field(ops.context(0), 5, 4))


def _encode_vcupd(ops, op, fn, _):
    ops.count(2, 3)
    return (_field(op, 31, 26) | _field(ops.register(0, "v"), 25, 21)
            | _field(ops.register(1, "v"), 20, 16) | _field(ops.mask(2), 10, 8))


def _encode_vguard(ops, op, fn, _):
    ops.count(6)
    return (_field(op, 31, 26) | _field(ops.register(0, "v"), 25, 21) | _field(ops.register(1, "r"), 20, 16)
            | _field(ops.register(2, "r"), 15, 11) | _field(ops.register(3, "r"), 10, 6)
            | _field(ops.context(4), 5, 4) | _field(ops.immediate(5, 0, 15), 3, 0))


# Packet queue
def _queue(op, vd=0, va=0, vb=0, mk=0, half=0):
    return _field(op, 31, 26) | _field(vd, 25, 21) | _field(va, 20, 16) | _field(vb, 15, 11) | _field(mk, 10, 8) | half


def _encode_queue_pop(ops, op, fn, _):
    ops.count(1, 2)
    return _queue(op, vd=ops.register(0, "v"), mk=ops.mask(1))


def _encode_queue_read(ops, op, fn, _):
    ops.count(2, 3)
    return _queue(op, vd=ops.register(0, "v"), va=ops.register(1, "v"), mk=ops.mask(2))


def _encode_queue_meta(ops, op, fn, _):
    ops.count(3, 4)
    return _queue(op, vd=ops.register(0, "v"), va=ops.register(1, "v"), mk=ops.mask(3),
                  half=ops.immediate(2, 0, 1))


def _encode_queue_stage(ops, op, fn, _):
    ops.count(1, 2)
    return _queue(op, va=ops.register(0, "v"), mk=ops.mask(1))


def _encode_queue_pair(ops, op, fn, _):
    ops.count(2, 3)
    return _queue(op, va=ops.register(0, "v"), vb=ops.register(1, "v"), mk=ops.mask(2))


ENCODERS = {
    "alu": _encode_alu, "imm_signed": _encode_imm_signed, "imm_unsigned": _encode_imm_unsigned,
    "shift": _encode_shift, "lui": _encode_lui, "branch": _encode_branch,
    "mask_branch": _encode_mask_branch, "div_branch": _encode_div_branch, "jmp": _encode_jmp, "jal": _encode_jal,
    "loop": _encode_loop, "loopi": _encode_loopi, "none": _encode_none, "dst": _encode_dst,
    "src": _encode_src, "exset": _encode_exset, "scalar_mem": _encode_scalar_mem,
    "vector_mem": _encode_vector_mem, "lane_mem": _encode_lane_mem, "field": _encode_field, "vop": _encode_vop,
    "vopi": _encode_vopi, "vcmp": _encode_vcmp, "vsel": _encode_vsel, "vbcst": _encode_vbcst,
    "vshuf": _encode_vop, "vcomp": _encode_vcomp, "vfsh": _encode_vfsh, "vfshi": _encode_vfshi,
    "viota": _encode_viota, "vext": _encode_vext, "mlog": _encode_mlog, "mnot": _encode_mnot,
    "msetl": _encode_msetl, "mgetl": _encode_mgetl, "ccrc": _encode_ccrc, "csum": _encode_csum,
    "ccrcsum": _encode_ccrcsum, "cctx": _encode_cctx, "vcupd": _encode_vcupd,
    "vguard": _encode_vguard,
    "queue_pop": _encode_queue_pop, "queue_read": _encode_queue_read, "queue_meta": _encode_queue_meta,
    "queue_stage": _encode_queue_stage, "queue_pair": _encode_queue_pair,
}


# DMA commands
DMA_FORMATS = {"dma_block", "dma_table", "dma_wait"}


def _dma_tag(ops, index):
    text = ops.items[index].strip().lower()
    match = re.match(r"^t([0-7])$", text)
    if not match:
        raise OperandError(f"operand {index + 1}: expected a tag t0 to t7, got '{ops.items[index]}'")
    return int(match.group(1))


def _encode_dma_block(ops, op, fn, _):
    ops.count(4)
    return (_field(op, 31, 26) | _field(ops.register(1, "r"), 20, 16) | _field(ops.register(2, "r"), 15, 11)
            | _field(ops.register(3, "r"), 10, 6) | _field(_dma_tag(ops, 0), 2, 0))


def _encode_dma_table(ops, op, fn, _):
    ops.count(4, 5)
    return (_field(op, 31, 26) | _field(ops.register(1, "r"), 20, 16) | _field(ops.register(2, "v"), 15, 11)
            | _field(ops.register(3, "v"), 10, 6) | _field(ops.mask(4), 5, 3) | _field(_dma_tag(ops, 0), 2, 0))


def _encode_dma_wait(ops, op, fn, _):
    ops.count(2)
    return _field(op, 31, 26) | _field(ops.register(0, "r"), 25, 21) | _field(_dma_tag(ops, 1), 2, 0)


def _dma_text(name, fmt, syllable):
    tag = syllable & 7
    fields = [(syllable >> low) & 31 for low in (21, 16, 11, 6)]
    if fmt == "dma_block":
        return f"{name} t{tag}, r{fields[1]}, r{fields[2]}, r{fields[3]}"
    if fmt == "dma_table":
        return f"{name} t{tag}, r{fields[1]}, v{fields[2]}, v{fields[3]}, m{(syllable >> 3) & 7}"
    return f"{name} r{fields[0]}, t{tag}"


for _name, _op, _fmt in (("dmrd", 0x18, "dma_block"), ("dmwr", 0x19, "dma_block"), ("dmtrd", 0x1A, "dma_table"),
                         ("dmtwr", 0x1B, "dma_table"), ("dmwait", 0x1C, "dma_wait")):
    _define(_name, 1, _op, _fmt)
ENCODERS.update({"dma_block": _encode_dma_block, "dma_table": _encode_dma_table, "dma_wait": _encode_dma_wait})


def split_operands(text):
    text = text.strip()
    if not text:
        return []
    items = [item.strip() for item in text.split(",")]
    if any(not item for item in items):
        raise OperandError("empty operand")
    return items


def split_mnemonic(word):
    """Returns (base, size code or None, hint, zero option, compare function or None)"""
    parts = word.lower().split(".")
    base = parts[0]
    rest = parts[1:]
    if base not in INSTRUCTIONS:
        raise OperandError(f"unknown mnemonic '{word}'")
    fmt = INSTRUCTIONS[base][2]
    size = None
    hint = 0
    zero = 0
    compare = None
    if fmt == "vcmp":
        if len(rest) != 2 or rest[0] not in COMPARE_FUNCTIONS or rest[1] not in SIZE_CODES:
            raise OperandError(f"'{word}': expected vcmp.<eq|ne|lt|le|ltu|leu>.<8|16|32>")
        return base, SIZE_CODES[rest[1]], 0, 0, COMPARE_FUNCTIONS.index(rest[0])
    if fmt in SIZED_FORMATS:
        if len(rest) != 1 or rest[0] not in SIZE_CODES:
            raise OperandError(f"'{word}': expected a size suffix .8, .16 or .32")
        size = SIZE_CODES[rest[0]]
    elif fmt in HINTED_FORMATS:
        if rest == ["t"]:
            hint = 1
        elif rest:
            raise OperandError(f"'{word}': the only suffix a branch takes is .t")
    elif base in ZERO_OPTION:
        if rest == ["z"]:
            zero = 1
        elif rest:
            raise OperandError(f"'{word}': the only suffix {base} takes is .z")
    elif rest:
        raise OperandError(f"'{word}': {base} takes no suffix")
    return base, size, hint, zero, compare


def encode_syllable(text, symbols, pc, final=True):
    """Returns (slot, syllable) for one instruction"""
    text = text.strip()
    word, _, rest = text.partition(" ")
    base, size, hint, zero, compare = split_mnemonic(word)
    slot, op, fmt, fn = INSTRUCTIONS[base]
    ops = _Operands(split_operands(rest), symbols, pc, final)
    if fmt == "vcmp":
        fn = compare
    extra = hint if fmt in HINTED_FORMATS else zero if base in ZERO_OPTION else size or 0
    return slot, ENCODERS[fmt](ops, op, fn, extra) & 0xFFFFFFFF


# Pseudo-instructions
def _li_syllables(rd, value):
    if rd == 0:
        raise OperandError("li to r0 has no effect")
    if not -0x80000000 <= value <= 0xFFFFFFFF:
        raise OperandError(f"li value {value} does not fit 32 bits")
    value &= 0xFFFFFFFF
    signed = _signed(value, 32)
    if -0x8000 <= signed <= 0x7FFF:
        return [f"addi r{rd}, r0, {signed}"]
    if value <= 0xFFFF:
        return [f"ori r{rd}, r0, {value:#x}"]
    high = value >> 16
    low = value & 0xFFFF
    syllables = [f"lui r{rd}, {high:#x}"]
    if low:
        syllables.append(f"ori r{rd}, r{rd}, {low:#x}")
    return syllables


def _context_fields(width, poly, init, xorout, reflect):
    module_dir = os.path.dirname(os.path.abspath(__file__))
    if module_dir not in sys.path:
        sys.path.insert(0, module_dir)
    try:
        import bmt_crcctx
    except ImportError as error:
        raise OperandError(f"crcctx needs the CRC context library: {error}") from None
    try:
        fields = list(bmt_crcctx.context_fields(width, poly, reflect, init, xorout))
    except ValueError as error:
        raise OperandError(f"crcctx: {error}") from None
    if len(fields) != 16 or any(not isinstance(v, int) or not 0 <= v < (1 << 64) for v in fields):
        raise OperandError("the CRC context library did not return 16 fields of 64 bits")
    return fields


def expand_pseudo(word, rest, symbols, final):
    """Returns a list of bundles, each a list of syllable texts"""
    ops = _Operands(split_operands(rest), symbols, 0, final)
    if word == "mov":
        ops.count(2)
        return [[f"or r{ops.register(0, 'r')}, r{ops.register(1, 'r')}, r0"]]
    if word == "li":
        ops.count(2)
        return [[syllable] for syllable in _li_syllables(ops.register(0, "r"), ops.value(1))]
    ops.count(8)
    context = ops.context(0)
    width = ops.immediate(1, 1, 64)
    poly = ops.immediate(2, 0, (1 << width) - 1)
    init = ops.immediate(3, 0, (1 << width) - 1)
    xorout = ops.immediate(4, 0, (1 << width) - 1)
    reflect = ops.immediate(5, 0, 1)
    low_reg = ops.register(6, "r")
    high_reg = ops.register(7, "r")
    if low_reg == 0 or high_reg == 0 or low_reg == high_reg:
        raise OperandError("crcctx needs two different scratch registers other than r0")
    fields = _context_fields(width, poly, init, xorout, bool(reflect))
    bundles = []
    for index, value in enumerate(fields):
        bundles += [[s] for s in _li_syllables(low_reg, value & 0xFFFFFFFF)]
        bundles += [[s] for s in _li_syllables(high_reg, value >> 32)]
        bundles.append([f"cctx ctx{context}, {index}, r{low_reg}, r{high_reg}"])
    return bundles


# Source lines
def _strip_comment(line):
    for marker in (";", "#"):
        position = line.find(marker)
        if position >= 0:
            line = line[:position]
    return line.strip()


class _Line:
    def __init__(self, number, labels, body):
        self.number = number
        self.labels = labels
        self.body = body


def _split_labels(text, filename, number):
    labels = []
    while True:
        match = re.match(r"^([A-Za-z_.][A-Za-z0-9_.]*)\s*:(.*)$", text)
        if not match:
            return labels, text.strip()
        name = match.group(1)
        if _is_register_name(name) or re.fullmatch(r"ctx[0-3]", name.lower()):
            raise AsmError(filename, number, f"'{name}' is a register name and cannot be a label")
        labels.append(name)
        text = match.group(2).strip()


class _Assembler:
    def __init__(self, filename):
        self.filename = filename
        self.symbols = {}
        self.line_pcs = {}
        self.auto_joins = []

    def error(self, number, reason):
        return AsmError(self.filename, number, reason)

    def _bundle_texts(self, body, number, final):
        """Returns the bundles of one source line, each a list of syllable texts"""
        if body.lower() == "nop":
            return [[]]
        parts = [part.strip() for part in body.split("|")]
        if any(not part for part in parts):
            raise self.error(number, "empty syllable between '|' separators")
        expanded = []
        for part in parts:
            word, _, rest = part.partition(" ")
            if word.lower() not in PSEUDO:
                expanded.append(part)
                continue
            bundles = expand_pseudo(word.lower(), rest, self.symbols, final)
            if len(bundles) == 1 and len(bundles[0]) == 1:
                expanded.append(bundles[0][0])
            elif len(parts) == 1:
                return bundles
            else:
                raise self.error(number, f"'{part}' takes {len(bundles)} bundles and must stand alone")
        return [expanded]

    def _lines(self, text):
        lines = []
        for number, raw in enumerate(text.splitlines(), start=1):
            stripped = _strip_comment(raw)
            if not stripped:
                continue
            labels, body = _split_labels(stripped, self.filename, number)
            lines.append(_Line(number, labels, body))
        return lines

    def _directive(self, line, pc, final):
        word, _, rest = line.body.partition(" ")
        word = word.lower()
        try:
            items = split_operands(rest)
            if word == ".equ":
                if len(items) != 2 or not SYMBOL_PATTERN.match(items[0]) or _is_register_name(items[0]):
                    raise OperandError(".equ takes a name and a value")
                if not final:
                    if items[0] in self.symbols:
                        raise OperandError(f"symbol '{items[0]}' is already defined")
                    self.symbols[items[0]] = evaluate(items[1], self.symbols, True)
                return pc, []
            if word == ".org":
                if len(items) != 1:
                    raise OperandError(".org takes one bundle number")
                target = evaluate(items[0], self.symbols, True)
                if not pc <= target < IMEM_BUNDLES:
                    raise OperandError(f".org {target} is behind the current bundle {pc} or outside the instruction memory")
                return target, [0] * (target - pc)
            if word == ".raw":
                if len(items) != NUM_SLOTS:
                    raise OperandError(".raw takes four syllable values, slot 0 first")
                bundle = 0
                for slot, item in enumerate(items):
                    value = evaluate(item, self.symbols, True)
                    if not 0 <= value <= 0xFFFFFFFF:
                        raise OperandError(f".raw value {item} does not fit 32 bits")
                    bundle |= value << (32 * slot)
                return pc + 1, [bundle]
        except OperandError as error:
            raise self.error(line.number, str(error)) from None
        raise self.error(line.number, f"unknown directive '{word}'")

    def _pass(self, lines, final):
        pc = 0
        bundles = []
        for line in lines:
            # Check that no line changed size between the passes
            if not final:
                self.line_pcs[line.number] = pc
            elif self.line_pcs[line.number] != pc:
                raise self.error(line.number, "an earlier line changed size because a symbol was defined after its use")
            for label in line.labels:
                if not final:
                    if label in self.symbols:
                        raise self.error(line.number, f"symbol '{label}' is already defined")
                    self.symbols[label] = pc
            if not line.body:
                continue
            if line.body.startswith("."):
                pc, emitted = self._directive(line, pc, final)
                bundles += emitted
                continue
            try:
                texts = self._bundle_texts(line.body, line.number, final)
                for parts in texts:
                    bundles.append(self._encode_bundle(parts, pc, final))
                    if final and any(_needs_join(part) for part in parts):
                        self.auto_joins.append((pc, line.number))
                    pc += 1
            except OperandError as error:
                raise self.error(line.number, str(error)) from None
            if pc > IMEM_BUNDLES:
                raise self.error(line.number, "program exceeds 4096 bundles")
        return bundles

    def _encode_bundle(self, parts, pc, final):
        syllables = [0] * NUM_SLOTS
        texts = [None] * NUM_SLOTS
        for part in parts:
            slot, syllable = encode_syllable(part, self.symbols, pc, final)
            if texts[slot] is not None:
                raise OperandError(f"'{texts[slot]}' and '{part}' both need slot {slot}")
            texts[slot] = part
            syllables[slot] = syllable
        return sum(s << (32 * i) for i, s in enumerate(syllables))

    def run(self, text):
        lines = self._lines(text)
        self._pass(lines, final=False)
        bundles = self._pass(lines, final=True)
        if self.auto_joins:
            self._place_joins(bundles)
        return bundles

    # Fill in the join of every divergent branch that does not name one
    def _place_joins(self, bundles):
        graph = ControlFlow(bundles)
        for pc, number in self.auto_joins:
            join, reason = graph.join_of(pc)
            if join is None:
                raise self.error(number, reason)
            offset = ((join - pc + IMEM_BUNDLES // 2) % IMEM_BUNDLES) - IMEM_BUNDLES // 2
            if not -512 <= offset < 512:
                raise self.error(number, f"the join of the divergent branch is bundle {join}, offset {offset} "
                                         "does not fit 10 bits; name a join within -512 to 511")
            bundles[pc] |= (offset & 0x3FF) << 11


def _needs_join(text):
    word, _, rest = text.strip().partition(" ")
    return word.lower().split(".")[0] in DIVERGENT and len(split_operands(rest)) == 2


# Reconvergence points
EXIT = -1


class ControlFlow:
    """Bundle-level control-flow graph of an assembled program and its post-dominators"""

    def __init__(self, bundles):
        self.count = len(bundles)
        self.successors = [self._successors(pc, bundles[pc] & 0xFFFFFFFF) for pc in range(self.count)]

        # Take the loop-end bundle back to the body start as well as on
        for pc in range(self.count):
            syllable = bundles[pc] & 0xFFFFFFFF
            if syllable >> 26 in (0x1C, 0x1D) and syllable & 0xFFF:
                end = pc + (syllable & 0xFFF)
                if end < self.count and pc + 1 not in self.successors[end]:
                    self.successors[end].append(self._node(pc + 1))
        self.post_dominators = self._post_dominators()

    def _node(self, pc):
        return pc if 0 <= pc < self.count else EXIT

    def _successors(self, pc, syllable):
        op = syllable >> 26
        following = self._node(pc + 1)
        if 0x10 <= op <= 0x17:
            return [following, self._node((pc + _signed(syllable & 0x7FFF, 15)) & PC_MASK)]
        if op == 0x18:
            return [self._node((pc + _signed(syllable & 0x7FFF, 15)) & PC_MASK)]
        if op in (0x1A, 0x20):
            return [EXIT]
        if op in (0x1C, 0x1D):
            skip = self._node(pc + (syllable & 0xFFF) + 1)
            if op == 0x1D:
                return [skip] if (syllable >> 12) & 0x3FFF == 0 else [following]
            return [following, skip]
        if op in (0x28, 0x29):
            return [self._node((pc + _signed(syllable & 0x7FF, 11)) & PC_MASK), following]
        return [following]

    # Iterate pdom(n) = {n} | intersection of pdom(s) over successors s, with the
    # exit as bit 0 and bundle pc as bit pc + 1; None stands for a bundle from
    # which no path is known to reach the exit yet
    def _post_dominators(self):
        bit = lambda node: 1 << (node + 1)
        sets = [None] * self.count
        changed = True
        while changed:
            changed = False
            for pc in reversed(range(self.count)):
                common = None
                for successor in self.successors[pc]:
                    value = bit(EXIT) if successor == EXIT else sets[successor]
                    if value is not None:
                        common = value if common is None else common & value
                value = None if common is None else common | bit(pc)
                if value != sets[pc]:
                    sets[pc] = value
                    changed = True
        return sets

    def join_of(self, pc):
        """Returns (join, None) with the immediate post-dominator of pc, or (None, reason)"""
        if self.post_dominators[pc] is None:
            return None, "no path from the divergent branch reaches a halt, a jr or the program end; name the join"
        strict = self.post_dominators[pc] & ~(1 << (pc + 1))
        size = bin(strict).count("1")
        for node in range(self.count):
            if strict >> (node + 1) & 1 and bin(self.post_dominators[node]).count("1") == size:
                return node, None
        return None, ("the paths of the divergent branch meet only at the program end (a halt, a jr or the last "
                      "bundle); name the join")


def assemble(text, filename="<string>"):
    """Assembles source text into a list of 128-bit bundles, bundle 0 first"""
    return _Assembler(filename).run(text)


def assemble_file(path):
    with open(path, encoding="utf-8") as source:
        return assemble(source.read(), path)


def to_hex_lines(bundles):
    return [f"{bundle:032x}" for bundle in bundles]


# Disassembler
def _signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def _reverse_table():
    table = {}
    for name, (slot, op, fmt, fn) in INSTRUCTIONS.items():
        key = (slot, op, fn) if fmt in ("alu", "vop", "vopi", "mlog", "mnot") else (slot, op)
        table.setdefault(key, []).append((name, fmt))
    return table


REVERSE = _reverse_table()


def disassemble_syllable(slot, syllable, pc=None):
    """Returns the text of one syllable, or None when the encoding is not a known instruction"""
    op = syllable >> 26
    if op == 0:
        return ""
    rd = (syllable >> 21) & 31
    ra = (syllable >> 16) & 31
    rb = (syllable >> 11) & 31
    fn6 = syllable & 0x3F
    size = (syllable >> 6) & 3

    def target(offset):
        offset = _signed(offset, 15)
        return str(offset) if pc is None else str((pc + offset) & PC_MASK)

    if slot == 3 and op == 0x01:
        mode = (syllable >> 2) & 3
        zero = ".z" if syllable & 2 else ""
        rc = (syllable >> 6) & 31
        ctx = (syllable >> 4) & 3
        if mode == 1:
            return f"ccrc{zero} r{rd}, r{ra}, r{rb}, ctx{ctx}"
        if mode == 2:
            return f"csum{zero} r{rd}, r{ra}, r{rb}, r{rc}"
        if mode == 3:
            return f"ccrcsum{zero} r{rd}, r{ra}, r{rb}, r{rc}, ctx{ctx}"
        return None
    if slot == 0 and op == 0x01:
        key = (0, op, syllable & 0xF)
    elif slot == 2 and op in (0x01, 0x02, 0x0C):
        key = (2, op, fn6)
    else:
        key = (slot, op)
    if key not in REVERSE:
        return None
    name, fmt = REVERSE[key][0]
    if fmt in DMA_FORMATS:
        return _dma_text(name, fmt, syllable)
    hint = ".t" if syllable & (0x1000000 if fmt == "div_branch" else 0x8000) else ""
    sz = SIZE_NAMES.get(size)
    if fmt in SIZED_FORMATS and sz is None:
        return None
    mk = (syllable >> 8) & 7
    width = (syllable >> 7) & 0x3F
    imm16 = syllable & 0xFFFF
    forms = {
        "alu": lambda: f"{name} r{rd}, r{ra}, r{rb}",
        "imm_signed": lambda: f"{name} r{rd}, r{ra}, {_signed(imm16, 16)}",
        "imm_unsigned": lambda: f"{name} r{rd}, r{ra}, {imm16:#x}",
        "shift": lambda: f"{name} r{rd}, r{ra}, {syllable & 31}",
        "lui": lambda: f"lui r{rd}, {imm16:#x}",
        "branch": lambda: f"{name}{hint} r{rd}, r{ra}, {target(syllable & 0x7FFF)}",
        "mask_branch": lambda: f"{name}{hint} m{rd & 7}, {target(syllable & 0x7FFF)}",
        "div_branch": lambda: f"{name}{hint} m{rd & 7}, {_short_text(pc, syllable & 0x7FF, 11)}, "
                              f"{_short_text(pc, (syllable >> 11) & 0x3FF, 10)}",
        "jmp": lambda: f"jmp {target(syllable & 0x7FFF)}",
        "jal": lambda: f"jal r{rd}, {target(syllable & 0x7FFF)}",
        "src": lambda: f"{name} r{ra}",
        "dst": lambda: f"{name} r{rd}",
        "exset": lambda: f"exset m{rd & 7}",
        "none": lambda: name,
        "loop": lambda: f"loop r{ra}, {_loop_text(pc, syllable)}",
        "loopi": lambda: f"loopi {(syllable >> 12) & 0x3FFF}, {_loop_text(pc, syllable)}",
        "scalar_mem": lambda: f"{name} r{rd}, {_signed(imm16, 16)}(r{ra})",
        "vector_mem": lambda: f"{name} v{rd}, {_signed(syllable & 0x1FFF, 13)}(r{ra}), m{(syllable >> 13) & 7}",
        "lane_mem": lambda: f"{name} v{rd}, r{ra}, v{rb}, m{mk}",
        "field": lambda: (f"{name} v{rd}, v{ra}, {syllable & 0x7F}, {width}, m{(syllable >> 13) & 7}"
                          if 1 <= width <= 32 else None),
        "vop": lambda: f"{name}.{sz} v{rd}, v{ra}, v{rb}, m{mk}",
        "vopi": lambda: f"{name}.{sz} v{rd}, v{ra}, {rb}, m{mk}",
        "vcmp": lambda: (f"vcmp.{COMPARE_FUNCTIONS[fn6]}.{sz} m{rd & 7}, v{ra}, v{rb}, m{mk}"
                         if fn6 < len(COMPARE_FUNCTIONS) else None),
        "vsel": lambda: f"vsel v{rd}, v{ra}, v{rb}, m{mk}",
        "vbcst": lambda: f"vbcst.{sz} v{rd}, r{ra}, m{mk}",
        "vshuf": lambda: f"vshuf.{sz} v{rd}, v{ra}, v{rb}, m{mk}",
        "vcomp": lambda: f"vcomp.{sz} v{rd}, v{ra}, m{mk}",
        "vfsh": lambda: f"vfsh v{rd}, v{ra}, v{rb}, r{syllable & 31}, m{mk}",
        "vfshi": lambda: f"vfshi v{rd}, v{ra}, v{rb}, {fn6}, m{mk}",
        "viota": lambda: f"viota.{sz} v{rd}, m{mk}",
        "vext": lambda: f"vext r{rd}, v{ra}, {syllable & 15}",
        "mlog": lambda: f"{name} m{rd & 7}, m{ra & 7}, m{rb & 7}",
        "mnot": lambda: f"mnot m{rd & 7}, m{ra & 7}",
        "msetl": lambda: f"msetl m{rd & 7}, r{ra}",
        "mgetl": lambda: f"mgetl r{rd}, m{ra & 7}",
        "cctx": lambda: f"cctx ctx{(syllable >> 4) & 3}, {(syllable >> 21) & 15}, r{ra}, r{rb}",
        "vcupd": lambda: f"vcupd v{rd}, v{ra}, m{mk}",
        "vguard": lambda: f"vguard v{rd}, r{ra}, r{rb}, r{(syllable >> 6) & 31}, ctx{(syllable >> 4) & 3}, {syllable & 15}",
        "queue_pop": lambda: f"rxpop v{rd}, m{mk}",
        "queue_read": lambda: f"{name} v{rd}, v{ra}, m{mk}",
        "queue_meta": lambda: f"rxmeta v{rd}, v{ra}, {syllable & 1}, m{mk}",
        "queue_stage": lambda: f"txseg v{ra}, m{mk}",
        "queue_pair": lambda: f"{name} v{ra}, v{rb}, m{mk}",
    }
    return forms[fmt]()


def _short_text(pc, offset, bits):
    offset = _signed(offset, bits)
    return str(offset) if pc is None else str((pc + offset) & PC_MASK)


def _loop_text(pc, syllable):
    offset = syllable & 0xFFF
    return str(offset) if pc is None else str((pc + offset) & PC_MASK)


def disassemble(bundle, pc=None):
    """Returns the text of one bundle; raises ValueError on an unknown encoding"""
    texts = []
    for slot in range(NUM_SLOTS):
        syllable = (bundle >> (32 * slot)) & 0xFFFFFFFF
        text = disassemble_syllable(slot, syllable, pc)
        if text is None:
            raise ValueError(f"slot {slot} syllable {syllable:#010x} is not a known instruction")
        if text:
            texts.append(text)
    return " | ".join(texts) if texts else "nop"


def main(argv=None):
    parser = argparse.ArgumentParser(description="Assembles a program into bundle hex lines.")
    parser.add_argument("source")
    parser.add_argument("-o", "--output", help="hex file to write (default: standard output)")
    args = parser.parse_args(argv)
    try:
        bundles = assemble_file(args.source)
    except AsmError as error:
        print(error, file=sys.stderr)
        return 1
    except OSError as error:
        print(f"{args.source}: error: {error.strerror}", file=sys.stderr)
        return 1
    text = "".join(line + "\n" for line in to_hex_lines(bundles))
    if args.output:
        with open(args.output, "w", encoding="utf-8") as output:
            output.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
