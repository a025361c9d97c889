# ============================================================================
# coding.py : CRC, convolutional, Reed-Solomon and scrambler coding
# ============================================================================

import numpy as np

# ----------------------------------------------------------------------------
# Bit order
# ----------------------------------------------------------------------------

def octets_to_bits(octets):
    """Octets to bits in sending order, least significant bit first."""
    data = np.frombuffer(bytes(octets), dtype=np.uint8)
    return np.unpackbits(data, bitorder="little")


def bits_to_octets(bits):
    return bytes(np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little"))


def int_to_bits(value, width):
    return np.array([(value >> i) & 1 for i in range(width)], dtype=np.uint8)


def bits_to_int(bits):
    return sum(int(b) << i for i, b in enumerate(bits))


# ----------------------------------------------------------------------------
# CRC-16
# ----------------------------------------------------------------------------

CRC_POLY_REFLECTED = 0x8408


def crc16(bits):
    register = 0
    for bit in bits:
        feedback = (register ^ int(bit)) & 1
        register >>= 1
        if feedback:
            register ^= CRC_POLY_REFLECTED
    return register


# ----------------------------------------------------------------------------
# Convolutional code, K=7, generators 133 and 171
# ----------------------------------------------------------------------------

CONV_TAIL = 6


def conv_encode(bits):
    """Returns (position, polarity) bits, six tail bits included."""
    u = np.concatenate([np.zeros(CONV_TAIL, np.uint8),
                        np.asarray(bits, dtype=np.uint8),
                        np.zeros(CONV_TAIL, np.uint8)])
    count = len(u) - CONV_TAIL

    def delayed(d):
        return u[CONV_TAIL - d:CONV_TAIL - d + count]

    position = delayed(0) ^ delayed(2) ^ delayed(3) ^ delayed(5) ^ delayed(6)
    polarity = delayed(0) ^ delayed(1) ^ delayed(2) ^ delayed(3) ^ delayed(6)
    return position, polarity


# ----------------------------------------------------------------------------
# GF(2^6) and RS(63,55)
# ----------------------------------------------------------------------------

GF_PRIMITIVE = 0x43
GF_ORDER = 63
RS_N = 63
RS_K = 55
RS_PARITY = RS_N - RS_K

GF_EXP = [0] * (2 * GF_ORDER)
GF_LOG = [0] * (GF_ORDER + 1)
_value = 1
for _power in range(GF_ORDER):
    GF_EXP[_power] = GF_EXP[_power + GF_ORDER] = _value
    GF_LOG[_value] = _power
    _value <<= 1
    if _value & 0x40:
        _value ^= GF_PRIMITIVE


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return GF_EXP[GF_LOG[a] + GF_LOG[b]]


def rs_generator():
    """Coefficients of g(x), highest degree first, roots alpha^1..alpha^8."""
    poly = [1]
    for root in range(1, RS_PARITY + 1):
        shifted = poly + [0]
        scaled = [0] + [gf_mul(c, GF_EXP[root]) for c in poly]
        poly = [a ^ b for a, b in zip(shifted, scaled)]
    return poly


RS_GENERATOR = rs_generator()


def rs_parity(message):
    """Parity p_7..p_0 of one block, message in sending order."""
    remainder = [0] * RS_PARITY
    for symbol in message:
        feedback = symbol ^ remainder[0]
        remainder = remainder[1:] + [0]
        if feedback:
            for j in range(RS_PARITY):
                remainder[j] ^= gf_mul(feedback, RS_GENERATOR[j + 1])
    return remainder


def rs_encode(symbols):
    """Splits into blocks of 55, the last shortened, and appends parity."""
    symbols = [int(s) for s in symbols]
    coded = []
    for start in range(0, len(symbols), RS_K):
        block = symbols[start:start + RS_K]
        coded += block + rs_parity(block)
    return coded


def bits_to_symbols(bits, width=6):
    bits = np.asarray(bits, dtype=np.uint8)
    padded = np.concatenate([bits, np.zeros(-len(bits) % width, np.uint8)])
    groups = padded.reshape(-1, width)
    return [int(v) for v in groups @ (1 << np.arange(width))]


def symbols_to_bits(symbols, width=6):
    return np.array([(s >> i) & 1 for s in symbols for i in range(width)],
                    dtype=np.uint8)


# ----------------------------------------------------------------------------
# Scrambler, 1 + x^14 + x^15
# ----------------------------------------------------------------------------

SCRAMBLER_LEN = 15


def scrambler_seed(code):
    """z_-15..z_-1 from the preamble code."""
    return [1] + [1 if c == -1 else 0 for c in code[:SCRAMBLER_LEN - 1]]


def scrambler(seed, count):
    """z_0..z_{count-1}."""
    z = list(seed) + [0] * count
    for k in range(count):
        z[k + SCRAMBLER_LEN] = z[k + 1] ^ z[k]
    return np.array(z[SCRAMBLER_LEN:], dtype=np.uint8)
