"""NVMe protection information: guards, tuples and the verify decision"""

CHECK_INPUT = b"123456789"
TAG_ESCAPE = 0xFFFF


class BitCrc:
    """CRC of the parametrized model, one bit at a time, with a byte table taken from the same bit loop"""

    def __init__(self, name, width, poly, init, xorout, reflect, check):
        self.name = name
        self.width = width
        self.poly = poly
        self.init = init
        self.xorout = xorout
        self.reflect = reflect
        self.check = check
        self.mask = (1 << width) - 1
        self.top = 1 << (width - 1)
        self.reversed_poly = int(format(poly, f"0{width}b")[::-1], 2)
        self.table = [self._bits(index if reflect else index << (width - 8)) for index in range(256)]

    def _bits(self, register):
        for _ in range(8):
            if self.reflect:
                register = (register >> 1) ^ (self.reversed_poly if register & 1 else 0)
            else:
                register = ((register << 1) ^ (self.poly if register & self.top else 0)) & self.mask
        return register

    def _start(self):
        if self.reflect:
            return int(format(self.init, f"0{self.width}b")[::-1], 2)
        return self.init

    def bitwise(self, data):
        register = self._start()
        for byte in data:
            register ^= byte if self.reflect else byte << (self.width - 8)
            register = self._bits(register)
        return register ^ self.xorout

    def compute(self, data):
        register = self._start()
        table = self.table
        if self.reflect:
            for byte in data:
                register = table[(register ^ byte) & 0xFF] ^ (register >> 8)
        else:
            shift = self.width - 8
            mask = self.mask
            for byte in data:
                register = ((register << 8) & mask) ^ table[((register >> shift) ^ byte) & 0xFF]
        return register ^ self.xorout


CRC64_NVME = BitCrc("CRC-64/NVME", 64, 0xAD93D23594C93659, (1 << 64) - 1, (1 << 64) - 1, True,
                    0xAE8B14860A799888)
CRC16_T10DIF = BitCrc("CRC-16/T10-DIF", 16, 0x8BB7, 0, 0, False, 0xD0DB)
CRC32C = BitCrc("CRC-32C", 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, True, 0xE3069283)


def self_check():
    """Returns a list of failures: check values, and the table loop against the bit loop"""
    failures = []
    sample = bytes((31 * index * index + 7 * index + 3) & 0xFF for index in range(700))
    for crc in (CRC64_NVME, CRC16_T10DIF, CRC32C):
        for label, value in (("bitwise", crc.bitwise(CHECK_INPUT)), ("table", crc.compute(CHECK_INPUT))):
            if value != crc.check:
                failures.append(f"{crc.name} {label} check value {value:#x}, catalogue {crc.check:#x}")
        for length in (0, 1, 63, 64, 65, 512, 700):
            if crc.compute(sample[:length]) != crc.bitwise(sample[:length]):
                failures.append(f"{crc.name} table and bitwise loops differ on {length} bytes")
    return failures


class Format:
    """Tuple format: guard CRC, field sizes and offsets within the tuple"""

    def __init__(self, name, crc, guard_bytes, ref_bytes):
        self.name = name
        self.crc = crc
        self.guard_bytes = guard_bytes
        self.app_offset = guard_bytes
        self.ref_offset = guard_bytes + 2
        self.ref_bytes = ref_bytes
        self.size = guard_bytes + 2 + ref_bytes
        self.ref_mask = (1 << (8 * ref_bytes)) - 1


# 64b guard: guard 0-7, application tag 8-9, reference tag 10-15; 16b guard: 0-1, 2-3, 4-7
GUARD64 = Format("guard64", CRC64_NVME, 8, 6)
GUARD16 = Format("guard16", CRC16_T10DIF, 2, 4)
FORMATS = {fmt.name: fmt for fmt in (GUARD64, GUARD16)}


def build_tuple(fmt, data, app_tag, ref_tag):
    guard = fmt.crc.compute(data)
    return (guard.to_bytes(fmt.guard_bytes, "big") + (app_tag & 0xFFFF).to_bytes(2, "big")
            + (ref_tag & fmt.ref_mask).to_bytes(fmt.ref_bytes, "big"))


def split_tuple(fmt, tuple_bytes):
    """Returns (guard, application tag, reference tag)"""
    guard = int.from_bytes(tuple_bytes[:fmt.guard_bytes], "big")
    app_tag = int.from_bytes(tuple_bytes[fmt.app_offset:fmt.app_offset + 2], "big")
    ref_tag = int.from_bytes(tuple_bytes[fmt.ref_offset:fmt.ref_offset + fmt.ref_bytes], "big")
    return guard, app_tag, ref_tag


def expected_ref_tag(fmt, initial, index):
    return (initial + index) & fmt.ref_mask


def block_fails(fmt, pi_type, data, tuple_bytes, app_tag, app_mask, ref_tag):
    """Verify decision of one block: True when some check that applies fails"""
    guard, stored_app, stored_ref = split_tuple(fmt, tuple_bytes)
    if pi_type in (1, 2):
        if stored_app == TAG_ESCAPE:
            return False
    elif pi_type == 3:
        if stored_app == TAG_ESCAPE and stored_ref == fmt.ref_mask:
            return False
    else:
        raise ValueError(f"PI type {pi_type}")
    if guard != fmt.crc.compute(data):
        return True
    if (stored_app ^ app_tag) & app_mask & 0xFFFF:
        return True
    return pi_type in (1, 2) and stored_ref != ref_tag & fmt.ref_mask


def verify_blocks(fmt, pi_type, blocks, tuples, app_tag, app_mask, initial):
    """Failing flags of consecutive blocks, block k checked against the initial tag + k"""
    return [block_fails(fmt, pi_type, data, tuple_bytes, app_tag, app_mask, expected_ref_tag(fmt, initial, index))
            for index, (data, tuple_bytes) in enumerate(zip(blocks, tuples))]


def generate_tuples(fmt, blocks, app_tag, initial):
    return [build_tuple(fmt, data, app_tag, expected_ref_tag(fmt, initial, index)) for index, data in enumerate(blocks)]


def run_bitmaps(flags, per_run=8):
    """Bit k of word r is set when block 8r + k failed"""
    words = []
    for start in range(0, len(flags), per_run):
        words.append(sum(1 << bit for bit, failed in enumerate(flags[start:start + per_run]) if failed))
    return words


if __name__ == "__main__":
    import sys
    problems = self_check()
    for problem in problems:
        print(f"pi_ref: {problem}")
    print("pi_ref: check values " + ("failed" if problems else "match"))
    sys.exit(1 if problems else 0)
