# ============================================================================
# air.py : NVU-1 frame to ternary pulse stream
# ============================================================================

import math

import numpy as np
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from . import coding

# ----------------------------------------------------------------------------
# Numerology
# ----------------------------------------------------------------------------

PRF_LOW = 62.4
PRF_HIGH = 124.8
RATE_LOW = 6.8
RATE_HIGH = 27.2

SPREAD = {PRF_LOW: 4, PRF_HIGH: 2}
STS_SPACING = {PRF_LOW: 8, PRF_HIGH: 4}
SYMBOL_SAMPLES = {RATE_LOW: 64, RATE_HIGH: 16}
BURST_CHIPS = {(PRF_LOW, RATE_LOW): 8, (PRF_LOW, RATE_HIGH): 2,
               (PRF_HIGH, RATE_LOW): 16, (PRF_HIGH, RATE_HIGH): 4}
HOP_POSITIONS = {PRF_LOW: 2, PRF_HIGH: 1}

CODE_LENGTHS = (31, 127)
SFD_LENGTHS = (8, 16)
PSR_MIN = 32
PSR_MAX = 4096
STS_SEGMENTS = (0, 1, 2, 4)
STS_GAP = 512
STS_ACTIVE = 32768
STS_SEGMENT = STS_GAP + STS_ACTIVE
BLOCK_BITS = 128

PHR_BITS = 32
PHR_SYMBOLS = PHR_BITS + coding.CONV_TAIL
LEN_MAX = 1023

TERNARY_CODE = {0: 0b00, 1: 0b01, -1: 0b11}
CODE_TERNARY = {0b00: 0, 0b01: 1, 0b11: -1, 0b10: 0}


def default_config():
    return {
        "prf": PRF_LOW,
        "code": legendre_code(31),
        "psr": 64,
        "sfd": [-1, 0, -1, 1, 0, 1, -1, -1],
        "sts_segments": 0,
        "sts_key": 0,
        "sts_iv": 0,
        "sts_frame": 0,
        "rate": RATE_LOW,
        "payload": None,
    }


def check_config(config):
    assert config["prf"] in SPREAD
    assert len(config["code"]) in CODE_LENGTHS
    assert PSR_MIN <= config["psr"] <= PSR_MAX
    assert len(config["sfd"]) in SFD_LENGTHS
    assert config["sts_segments"] in STS_SEGMENTS
    assert config["rate"] in SYMBOL_SAMPLES
    if config["payload"] is not None:
        assert len(config["payload"]) <= LEN_MAX


# ----------------------------------------------------------------------------
# Code tables
# ----------------------------------------------------------------------------

def legendre_code(length):
    squares = {(i * i) % length for i in range(1, length)}
    return [0] + [1 if i in squares else -1 for i in range(1, length)]


def table_words(elements, words):
    packed = [0] * words
    for i, value in enumerate(elements):
        packed[i // 16] |= TERNARY_CODE[value] << (2 * (i % 16))
    return packed


def table_elements(words, count):
    return [CODE_TERNARY[(words[i // 16] >> (2 * (i % 16))) & 3]
            for i in range(count)]


# ----------------------------------------------------------------------------
# Frame layout
# ----------------------------------------------------------------------------

def symbol_length(config):
    return len(config["code"]) * SPREAD[config["prf"]]


def sts_length(config):
    segments = config["sts_segments"]
    return segments * STS_SEGMENT + STS_GAP if segments else 0


def payload_symbols(length):
    octets = length + 2
    data_symbols = math.ceil(8 * octets / 6)
    blocks = math.ceil(data_symbols / coding.RS_K)
    return 6 * (data_symbols + coding.RS_PARITY * blocks) + coding.CONV_TAIL


def layout(config):
    """Sample index of each field start and of the frame end."""
    check_config(config)
    rmarker = (config["psr"] + len(config["sfd"])) * symbol_length(config)
    phr = rmarker + sts_length(config)
    if config["payload"] is None:
        return {"rmarker": rmarker, "sts": rmarker, "phr": None,
                "payload": None, "end": phr}
    payload = phr + PHR_SYMBOLS * SYMBOL_SAMPLES[RATE_LOW]
    end = payload + (payload_symbols(len(config["payload"]))
                     * SYMBOL_SAMPLES[config["rate"]])
    return {"rmarker": rmarker, "sts": rmarker, "phr": phr,
            "payload": payload, "end": end}


# ----------------------------------------------------------------------------
# Synchronization header
# ----------------------------------------------------------------------------

def preamble_symbol(config):
    spread = SPREAD[config["prf"]]
    symbol = np.zeros(symbol_length(config), dtype=np.int8)
    symbol[::spread] = config["code"]
    return symbol


def shr(config):
    symbol = preamble_symbol(config)
    factors = [1] * config["psr"] + list(config["sfd"])
    return np.concatenate([factor * symbol for factor in factors]).astype(np.int8)


# ----------------------------------------------------------------------------
# STS
# ----------------------------------------------------------------------------

def counter_block(iv, frame, block):
    return (iv + (frame % 2**32) * 2**32 + block) % 2**128


def sts_keystream(key, iv, frame, bits):
    blocks = math.ceil(bits / BLOCK_BITS)
    plain = b"".join(counter_block(iv, frame, b).to_bytes(16, "big")
                     for b in range(blocks))
    encryptor = Cipher(algorithms.AES(key.to_bytes(16, "big")),
                       modes.ECB()).encryptor()
    stream = encryptor.update(plain) + encryptor.finalize()
    return np.unpackbits(np.frombuffer(stream, np.uint8))[:bits]


def sts_pulse_count(config):
    return config["sts_segments"] * STS_ACTIVE // STS_SPACING[config["prf"]]


def sts(config):
    out = np.zeros(sts_length(config), dtype=np.int8)
    if not config["sts_segments"]:
        return out

    spacing = STS_SPACING[config["prf"]]
    per_segment = STS_ACTIVE // spacing
    pulse = np.arange(sts_pulse_count(config))
    position = (STS_GAP + STS_SEGMENT * (pulse // per_segment)
                + spacing * (pulse % per_segment))
    bits = sts_keystream(config["sts_key"], config["sts_iv"],
                         config["sts_frame"], len(pulse))
    out[position] = 1 - 2 * bits.astype(np.int8)
    return out


# ----------------------------------------------------------------------------
# PHR and payload bits
# ----------------------------------------------------------------------------

def phr_bits(length, rate):
    assert 0 <= length <= LEN_MAX
    header = np.concatenate([coding.int_to_bits(length, 10),
                             [1 if rate == RATE_HIGH else 0],
                             np.zeros(5, np.uint8)]).astype(np.uint8)
    crc = coding.crc16(header)
    return np.concatenate([header, coding.int_to_bits(crc, 16)])


def payload_bits(data):
    """RS-coded payload bits in sending order, before the convolutional code."""
    bits = coding.octets_to_bits(data)
    crc = coding.crc16(bits)
    bits = np.concatenate([bits, coding.int_to_bits(crc, 16)])
    symbols = coding.bits_to_symbols(bits)
    return coding.symbols_to_bits(coding.rs_encode(symbols))


# ----------------------------------------------------------------------------
# BPM-BPSK modulation
# ----------------------------------------------------------------------------

def modulate(blocks, config):
    """blocks: list of (input bits, rate). Returns samples from the PHR start."""
    prf = config["prf"]
    coded = []
    for bits, rate in blocks:
        position, polarity = coding.conv_encode(bits)
        coded += [(int(p), int(q), rate) for p, q in zip(position, polarity)]

    chips_total = sum(BURST_CHIPS[(prf, rate)] for _, _, rate in coded)
    z = coding.scrambler(coding.scrambler_seed(config["code"]), chips_total)

    samples = sum(SYMBOL_SAMPLES[rate] for _, _, rate in coded)
    out = np.zeros(samples, dtype=np.int8)
    start = 0
    index = 0
    for position, polarity, rate in coded:
        length = SYMBOL_SAMPLES[rate]
        chips = BURST_CHIPS[(prf, rate)]
        hop = int(z[index]) if HOP_POSITIONS[prf] == 2 else 0
        burst = start + position * length // 2 + hop * chips
        flips = (polarity ^ z[index:index + chips]).astype(np.int8)
        out[burst:burst + chips] = 1 - 2 * flips
        start += length
        index += chips
    return out


# ----------------------------------------------------------------------------
# Frame
# ----------------------------------------------------------------------------

def frame(config):
    """Ternary pulse stream (int8, index 0 = first preamble sample) and RMARKER."""
    places = layout(config)
    parts = [shr(config), sts(config)]
    if config["payload"] is not None:
        data = bytes(config["payload"])
        parts.append(modulate([(phr_bits(len(data), config["rate"]), RATE_LOW),
                               (payload_bits(data), config["rate"])], config))
    stream = np.concatenate(parts)
    assert len(stream) == places["end"]
    return stream, places["rmarker"]


def lane_words(stream, first_lane=0):
    """tx_pulse words per cycle, lane k in bits [2k+1:2k]."""
    padded = np.concatenate([np.zeros(first_lane, np.int8), stream])
    padded = np.concatenate([padded, np.zeros(-len(padded) % 8, np.int8)])
    codes = np.where(padded < 0, 3, padded).astype(np.int64).reshape(-1, 8)
    return [int(v) for v in codes @ (1 << (2 * np.arange(8)))]
