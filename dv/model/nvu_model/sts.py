# ============================================================================
# sts.py : STS keystream, pulse placement and STS CIR
# ============================================================================

import numpy as np
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

GAP = 512
ACTIVE = 32768
SEGMENT = GAP + ACTIVE
BLOCK_BITS = 128
SPACING = {0: 8, 1: 4}
SEGMENT_CODES = {0: 0, 1: 1, 2: 2, 3: 4}
CIR_TAPS = 64

# ----------------------------------------------------------------------------
# Keystream
# ----------------------------------------------------------------------------

def words_to_int(words):
    """Register words 0..3, word 0 least significant, to a 128-bit value."""
    return sum((int(w) & 0xFFFFFFFF) << (32 * i) for i, w in enumerate(words))


def int_to_words(value):
    return [(value >> (32 * i)) & 0xFFFFFFFF for i in range(4)]


def counter_block(iv, frame, block):
    return (iv + (frame & 0xFFFFFFFF) * 2**32 + block) % 2**128


def keystream_blocks(key, iv, frame, blocks):
    """Output bytes of blocks 0..blocks-1, each block encrypted on its own."""
    cipher = Cipher(algorithms.AES(key.to_bytes(16, "big")), modes.ECB()).encryptor()
    plain = b"".join(counter_block(iv, frame, b).to_bytes(16, "big") for b in range(blocks))
    return cipher.update(plain) + cipher.finalize()


def keystream(key, iv, frame, bits):
    blocks = -(-bits // BLOCK_BITS)
    stream = np.frombuffer(keystream_blocks(key, iv, frame, blocks), dtype=np.uint8)
    return np.unpackbits(stream, bitorder="big")[:bits]


def polarities(key, iv, frame, count):
    return 1 - 2 * keystream(key, iv, frame, count).astype(np.int8)


# ----------------------------------------------------------------------------
# Pulse placement
# ----------------------------------------------------------------------------

def pulses_per_segment(prf):
    return ACTIVE // SPACING[prf]


def pulse_offsets(prf, segments):
    """Sample offset of every STS pulse from the RMARKER."""
    per_segment = pulses_per_segment(prf)
    m = np.arange(segments * per_segment)
    return GAP + SEGMENT * (m // per_segment) + SPACING[prf] * (m % per_segment)


def sts_length(segments):
    return segments * SEGMENT + GAP if segments else 0


def last_pulse_offset(prf, segments):
    return int(pulse_offsets(prf, segments)[-1])


# ----------------------------------------------------------------------------
# STS CIR
# ----------------------------------------------------------------------------

def cir(samples, rmarker, prf, segments, signs, first_tap, taps=CIR_TAPS):
    """Float STS CIR: h[k] = sum over pulses of s_m r[R + offset_m + first_tap + k].

    samples is complex and indexed by sample, rmarker the RMARKER sample in it."""
    offsets = pulse_offsets(prf, segments) + rmarker + first_tap
    out = np.zeros(taps, dtype=complex)
    for k in range(taps):
        index = offsets + k
        valid = (index >= 0) & (index < len(samples))
        out[k] = np.dot(signs[valid], samples[index[valid]])
    return out


def segment_count(mode_field):
    return SEGMENT_CODES[mode_field & 3]
