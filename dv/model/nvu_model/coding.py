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


# ----------------------------------------------------------------------------
# RS(63,55) decoder
# ----------------------------------------------------------------------------

def gf_inverse(a):
    return GF_EXP[GF_ORDER - GF_LOG[a]]


def gf_power(exponent):
    return GF_EXP[exponent % GF_ORDER]


def poly_eval(coefficients, x):
    """Coefficients lowest degree first."""
    value = 0
    for c in reversed(coefficients):
        value = gf_mul(value, x) ^ c
    return value


def rs_syndromes(block):
    """S_1..S_8 of one block in sending order (highest degree first)."""
    assert len(block) <= RS_N
    syndromes = []
    for j in range(1, RS_PARITY + 1):
        root = gf_power(j)
        value = 0
        for symbol in block:
            value = gf_mul(value, root) ^ symbol
        syndromes.append(value)
    return syndromes


def berlekamp_massey(syndromes):
    locator = [1]
    previous = [1]
    length = 0
    shift = 1
    last_discrepancy = 1
    for n, _ in enumerate(syndromes):
        discrepancy = syndromes[n]
        for i in range(1, length + 1):
            if i < len(locator):
                discrepancy ^= gf_mul(locator[i], syndromes[n - i])
        if discrepancy == 0:
            shift += 1
            continue
        scale = gf_mul(discrepancy, gf_inverse(last_discrepancy))
        update = [0] * shift + [gf_mul(scale, c) for c in previous]
        candidate = [a ^ b for a, b in
                     zip(locator + [0] * (len(update) - len(locator)),
                         update + [0] * (len(locator) - len(update)))]
        if 2 * length <= n:
            previous = locator
            length = n + 1 - length
            last_discrepancy = discrepancy
            shift = 1
        else:
            shift += 1
        locator = candidate
    while len(locator) > 1 and locator[-1] == 0:
        locator.pop()
    return locator, length


def rs_decode_block(block):
    """Returns (corrected block, corrected symbol count); count is None when
    the block is uncorrectable."""
    block = [int(s) for s in block]
    syndromes = rs_syndromes(block)
    if not any(syndromes):
        return block, 0

    locator, errors = berlekamp_massey(syndromes)
    if errors > RS_PARITY // 2 or len(locator) - 1 != errors:
        return block, None

    # Chien search over the positions that exist in a shortened block
    last = len(block) - 1
    positions = [degree for degree in range(len(block))
                 if poly_eval(locator, gf_power(-degree)) == 0]
    if len(positions) != errors:
        return block, None

    # Forney, first consecutive root alpha^1
    evaluator = [0] * RS_PARITY
    for i, s in enumerate(syndromes):
        for j, c in enumerate(locator):
            if i + j < RS_PARITY:
                evaluator[i + j] ^= gf_mul(s, c)
    derivative = [locator[i] if i % 2 else 0 for i in range(1, len(locator))]
    corrected = list(block)
    for degree in positions:
        inverse = gf_power(-degree)
        denominator = poly_eval(derivative, inverse)
        if denominator == 0:
            return block, None
        magnitude = gf_mul(poly_eval(evaluator, inverse), gf_inverse(denominator))
        corrected[last - degree] ^= magnitude
    if any(rs_syndromes(corrected)):
        return block, None
    return corrected, errors


def rs_block_lengths(data_symbols):
    blocks = -(-data_symbols // RS_K)
    return [min(RS_K, data_symbols - RS_K * b) for b in range(blocks)]


def rs_decode(coded, data_symbols):
    """Data symbols, corrected count per block and an uncorrectable flag."""
    data = []
    counts = []
    failed = False
    start = 0
    for length in rs_block_lengths(data_symbols):
        block = coded[start:start + length + RS_PARITY]
        corrected, count = rs_decode_block(block)
        failed = failed or count is None
        counts.append(count)
        data += corrected[:length]
        start += length + RS_PARITY
    return data, counts, failed


# ----------------------------------------------------------------------------
# Soft-decision Viterbi, 64 states
# ----------------------------------------------------------------------------

# The state holds u_{k-1} in bit 5 down to u_{k-6} in bit 0.
CONV_STATES = 64


def conv_outputs(state, bit):
    register = (bit << 6) | state
    position = bin(register & 0o133).count("1") & 1
    polarity = bin(register & 0o171).count("1") & 1
    return position, polarity


CONV_TABLE = [[conv_outputs(state, bit) for bit in (0, 1)] for state in range(CONV_STATES)]


def viterbi_decode(soft_position, soft_polarity):
    """Soft values are positive for a coded 0. The block ends in state 0 after
    the six tail bits, which are not returned."""
    count = len(soft_position)
    unreachable = -np.inf
    metric = np.full(CONV_STATES, unreachable)
    metric[0] = 0.0
    decisions = np.zeros((count, CONV_STATES), dtype=np.int8)
    for k in range(count):
        updated = np.full(CONV_STATES, unreachable)
        sp = float(soft_position[k])
        sq = float(soft_polarity[k])
        for state in range(CONV_STATES):
            if metric[state] == unreachable:
                continue
            for bit in (0, 1):
                position, polarity = CONV_TABLE[state][bit]
                branch = (sp if position == 0 else -sp) + (sq if polarity == 0 else -sq)
                following = (bit << 5) | (state >> 1)
                candidate = metric[state] + branch
                if candidate > updated[following]:
                    updated[following] = candidate
                    decisions[k, following] = state & 1
        metric = updated

    bits = np.zeros(count, dtype=np.uint8)
    state = 0
    for k in range(count - 1, -1, -1):
        bits[k] = state >> 5
        state = ((state << 1) & (CONV_STATES - 1)) | int(decisions[k, state])
    return bits[:count - CONV_TAIL]
