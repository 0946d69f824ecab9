"""CRC context fields for the CRC and checksum unit"""

import sys

FIELD_COUNT = 16
FOLD_DEGREE = 64
WORD_MASK = (1 << 64) - 1

# Powers of x behind K0 to K7, in field order
FOLD_POWERS = (576, 512, 448, 384, 320, 256, 192, 128)


def clmul(a, b):
    """Carry-less product of two polynomials held as integers"""
    product = 0
    while b:
        if b & 1:
            product ^= a
        a <<= 1
        b >>= 1
    return product


def poly_divmod(dividend, divisor):
    """Quotient and remainder of carry-less division"""
    if divisor == 0:
        raise ZeroDivisionError("division by the zero polynomial")
    degree = divisor.bit_length() - 1
    quotient = 0
    while dividend.bit_length() - 1 >= degree:
        shift = dividend.bit_length() - 1 - degree
        quotient |= 1 << shift
        dividend ^= divisor << shift
    return quotient, dividend


def xpow_mod(power, modulus):
    """x to the given power modulo a polynomial"""
    return poly_divmod(1 << power, modulus)[1]


def reverse_bits(value, width):
    result = 0
    for _ in range(width):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def scaled_poly(width, poly):
    """The degree-64 polynomial P' = P * x^(64 - width) that the unit reduces by"""
    return (1 << FOLD_DEGREE) | (poly << (FOLD_DEGREE - width))


def _check_args(width, poly, init, xorout):
    if not isinstance(width, int) or not 1 <= width <= FOLD_DEGREE:
        raise ValueError(f"CRC width {width} is outside 1 to {FOLD_DEGREE}")
    for name, value in (("polynomial", poly), ("initial value", init), ("final XOR", xorout)):
        if not isinstance(value, int) or not 0 <= value < (1 << width):
            raise ValueError(f"{name} {value:#x} does not fit in {width} bits")


def context_fields(width, poly, reflect, init, xorout):
    """The sixteen 64-bit fields of a CRC context, in field order"""
    _check_args(width, poly, init, xorout)
    shift = FOLD_DEGREE - width
    modulus = scaled_poly(width, poly)

    # Fields defined by the instruction set
    config = width | (int(bool(reflect)) << 8)
    fields = [config, poly, init, xorout]

    # Fold and reduction distances
    fields += [xpow_mod(power, modulus) for power in FOLD_POWERS]

    # Barrett quotient without its x^64 term
    quotient = poly_divmod(1 << (2 * FOLD_DEGREE), modulus)[0]
    fields.append(quotient ^ (1 << FOLD_DEGREE))

    # Polynomial, initial accumulator and final XOR in the unit's domain
    fields.append(poly << shift)
    fields.append(init << shift)
    if reflect:
        fields.append(reverse_bits(xorout, FOLD_DEGREE))
    else:
        fields.append(xorout << shift)

    assert len(fields) == FIELD_COUNT
    assert all(0 <= value <= WORD_MASK for value in fields)
    return fields


def folded_crc(fields, data):
    """CRC computed the way the unit does it, from the context fields alone"""
    config = fields[0]
    width = config & 0x7F
    reflect = bool(config >> 8 & 1)
    k = fields[4:]
    modulus = (1 << FOLD_DEGREE) | k[9]

    # Message in the normal domain, initial accumulator over its first bytes
    stream = bytes(reverse_bits(b, 8) for b in data) if reflect else bytes(data)
    length = len(stream)
    bits = 8 * length
    init_term = k[10] << bits
    head = (init_term >> FOLD_DEGREE).to_bytes(length, "big") if length else b""
    stream = bytes(a ^ b for a, b in zip(stream, head))
    leftover = init_term & WORD_MASK

    # Fold 512-bit blocks in four 128-bit lanes, the last one shifted in
    blocks = [int.from_bytes(stream[i:i + 64], "big") for i in range(0, length, 64)]
    tail_bits = bits - 512 * (len(blocks) - 1) if blocks else 0
    accumulator = 0
    for index, block in enumerate(blocks):
        last = index == len(blocks) - 1
        if last and tail_bits < 512:
            high = accumulator >> (512 - tail_bits)
            accumulator = ((accumulator << tail_bits) & ((1 << 512) - 1)) | block
            accumulator ^= _fold512(high, k[0], k[1])
        else:
            accumulator = _fold512(accumulator, k[0], k[1]) ^ block

    # Reduce 512 to 128 bits, multiply by x^64, Barrett to 64 bits
    lanes = [accumulator >> (128 * i) & ((1 << 128) - 1) for i in range(4)]
    folded = lanes[0]
    for lane, (k_high, k_low) in zip(lanes[1:], ((k[6], k[7]), (k[4], k[5]), (k[2], k[3]))):
        folded ^= clmul(lane >> 64, k_high) ^ clmul(lane & WORD_MASK, k_low)
    widened = clmul(folded >> 64, k[7]) ^ ((folded & WORD_MASK) << 64)
    top = widened >> 64
    quotient = top ^ (clmul(top, k[8]) >> 64)
    remainder = (widened & WORD_MASK) ^ (clmul(quotient, k[9]) & WORD_MASK)

    # Final XOR and output alignment
    internal = remainder ^ leftover ^ k[11]
    if reflect:
        return reverse_bits(internal, FOLD_DEGREE)
    return internal >> (FOLD_DEGREE - width)


def _fold512(accumulator, k_high, k_low):
    result = 0
    for lane in range(4):
        value = accumulator >> (128 * lane) & ((1 << 128) - 1)
        folded = clmul(value >> 64, k_high) ^ clmul(value & WORD_MASK, k_low)
        result |= folded << (128 * lane)
    return result


def bitwise_crc(width, poly, reflect, init, xorout, data):
    """Shift-register CRC of the parametrized model, one bit at a time"""
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    register = init
    for byte in data:
        if reflect:
            byte = reverse_bits(byte, 8)
        for bit in range(7, -1, -1):
            feedback = bool(register & top) ^ bool(byte >> bit & 1)
            register = (register << 1) & mask
            if feedback:
                register ^= poly
    if reflect:
        register = reverse_bits(register, width)
    return register ^ xorout


# Catalogue check values over "123456789"
CHECKS = (
    ("CRC-32", 32, 0x04C11DB7, True, 0xFFFFFFFF, 0xFFFFFFFF, 0xCBF43926),
    ("CRC-32C", 32, 0x1EDC6F41, True, 0xFFFFFFFF, 0xFFFFFFFF, 0xE3069283),
    ("CRC-64/NVME", 64, 0xAD93D23594C93659, True, WORD_MASK, WORD_MASK, 0xAE8B14860A799888),
    ("CRC-64/ECMA-182", 64, 0x42F0E1EBA9EA3693, False, 0, 0, 0x6C40DF5F0B497347),
    ("CRC-64/WE", 64, 0x42F0E1EBA9EA3693, False, WORD_MASK, WORD_MASK, 0x62EC59E3F1A4F00A),
    ("CRC-16/ARC", 16, 0x8005, True, 0, 0, 0xBB3D),
    ("CRC-16/T10-DIF", 16, 0x8BB7, False, 0, 0, 0xD0DB),
    ("CRC-16/IBM-3740", 16, 0x1021, False, 0xFFFF, 0, 0x29B1),
    ("CRC-8/SMBUS", 8, 0x07, False, 0, 0, 0xF4),
    ("CRC-5/USB", 5, 0x05, True, 0x1F, 0x1F, 0x19),
)


def self_test():
    import random
    failures = 0
    for name, width, poly, reflect, init, xorout, check in CHECKS:
        fields = context_fields(width, poly, reflect, init, xorout)
        got_bitwise = bitwise_crc(width, poly, reflect, init, xorout, b"123456789")
        got_folded = folded_crc(fields, b"123456789")
        ok = got_bitwise == check and got_folded == check
        failures += not ok
        print(f"{'PASS' if ok else 'FAIL'} crcctx_check_{name}: bitwise {got_bitwise:#x} folded {got_folded:#x}")
    rng = random.Random(11)
    mismatches = 0
    for trial in range(300):
        width = rng.randint(1, 64)
        poly = rng.getrandbits(width)
        reflect = rng.random() < 0.5
        init = rng.getrandbits(width)
        xorout = rng.getrandbits(width)
        data = bytes(rng.getrandbits(8) for _ in range(rng.choice((0, 1, 3, 7, 8, 9, 63, 64, 65, 200, 300))))
        fields = context_fields(width, poly, reflect, init, xorout)
        if folded_crc(fields, data) != bitwise_crc(width, poly, reflect, init, xorout, data):
            mismatches += 1
    failures += mismatches != 0
    print(f"{'PASS' if not mismatches else 'FAIL'} crcctx_random_fold: {mismatches} of 300 differ")
    return failures


if __name__ == "__main__":
    try:
        sys.exit(1 if self_test() else 0)
    except Exception as error:  # report a crash as a failed check
        print(f"FAIL crcctx_self_test: {type(error).__name__}: {error}")
        sys.exit(2)
