"""Bitwise table CRC and one's-complement sums for expected values"""

import zlib

CHECK_INPUT = b"123456789"


def reverse_bits(value, width):
    result = 0
    for _ in range(width):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


class Crc:
    """Byte-at-a-time CRC of the parametrized model, with refin equal to refout"""

    def __init__(self, name, width, poly, init, xorout, reflect, check):
        self.name = name
        self.width = width
        self.poly = poly
        self.init = init
        self.xorout = xorout
        self.reflect = reflect
        self.check = check
        self.mask = (1 << width) - 1
        self.table = self._table()

    def _table(self):
        table = []
        if self.reflect:
            reversed_poly = reverse_bits(self.poly, self.width)
            for index in range(256):
                value = index
                for _ in range(8):
                    value = (value >> 1) ^ reversed_poly if value & 1 else value >> 1
                table.append(value)
        else:
            top = 1 << (self.width - 1)
            for index in range(256):
                value = index << (self.width - 8)
                for _ in range(8):
                    value = ((value << 1) ^ self.poly) & self.mask if value & top else (value << 1) & self.mask
                table.append(value)
        return table

    def _start(self):
        return reverse_bits(self.init, self.width) if self.reflect else self.init

    def _step(self, register, byte):
        if self.reflect:
            return self.table[(register ^ byte) & 0xFF] ^ (register >> 8)
        return ((register << 8) & self.mask) ^ self.table[((register >> (self.width - 8)) ^ byte) & 0xFF]

    def _finish(self, register):
        return register ^ self.xorout

    def compute(self, data):
        register = self._start()
        for byte in data:
            register = self._step(register, byte)
        return self._finish(register)

    def prefixes(self, data):
        """CRC of every prefix data[:n], n from 0 to len(data)"""
        register = self._start()
        values = [self._finish(register)]
        for byte in data:
            register = self._step(register, byte)
            values.append(self._finish(register))
        return values


CRC32 = Crc("crc32", 32, 0x04C11DB7, 0xFFFFFFFF, 0xFFFFFFFF, True, 0xCBF43926)
CRC32C = Crc("crc32c", 32, 0x1EDC6F41, 0xFFFFFFFF, 0xFFFFFFFF, True, 0xE3069283)
CRC64_NVME = Crc("crc64_nvme", 64, 0xAD93D23594C93659, (1 << 64) - 1, (1 << 64) - 1, True,
                 0xAE8B14860A799888)
CRC64_ECMA = Crc("crc64_ecma", 64, 0x42F0E1EBA9EA3693, 0, 0, False, 0x6C40DF5F0B497347)

CATALOGUE = {crc.name: crc for crc in (CRC32, CRC32C, CRC64_NVME, CRC64_ECMA)}


def self_check():
    """Catalogue check values, and CRC-32 against zlib on a few buffers"""
    for crc in CATALOGUE.values():
        value = crc.compute(CHECK_INPUT)
        if value != crc.check:
            raise SystemExit(f"{crc.name}: check value {value:#x}, catalogue {crc.check:#x}")
    sample = bytes((7 * index * index + 13) & 0xFF for index in range(300))
    prefixes = CRC32.prefixes(sample)
    for length in (0, 1, 2, 63, 64, 65, 299, 300):
        if prefixes[length] != zlib.crc32(sample[:length]):
            raise SystemExit(f"crc32 of {length} bytes differs from zlib")


def word_sum(data):
    """Plain sum of big-endian 16-bit words, unfolded, as a checksum seed"""
    if len(data) % 2:
        data = bytes(data) + b"\0"
    return sum(data[index] << 8 | data[index + 1] for index in range(0, len(data), 2))
