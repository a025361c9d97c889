#!/usr/bin/env python3
# ============================================================================
# test_air.py : self-test of the air-format reference model
# ============================================================================

import itertools
import math
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import air, coding, pulse  # noqa: E402

results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
    else:
        results["failed"] += 1
        print(f"FAIL {name} {detail}")


# ----------------------------------------------------------------------------
# Independent references
# ----------------------------------------------------------------------------

def conv_reference(bits, generators=(0o133, 0o171)):
    register = 0
    outputs = ([], [])
    for bit in list(bits) + [0] * 6:
        register = (register >> 1) | (int(bit) << 6)
        for out, mask in zip(outputs, generators):
            out.append(bin(register & mask).count("1") & 1)
    return outputs


def payload_symbol_count(length):
    data_symbols = math.ceil(8 * (length + 2) / 6)
    blocks = math.ceil(data_symbols / 55)
    return 6 * (data_symbols + 8 * blocks) + 6


SYMBOL_SAMPLES = {6.8: 64, 27.2: 16}
BURST_CHIPS = {(62.4, 6.8): 8, (62.4, 27.2): 2, (124.8, 6.8): 16, (124.8, 27.2): 4}
HOPS = {62.4: 2, 124.8: 1}


def scrambler_reference(code, count):
    state = 1 << 14
    for i, element in enumerate(code[:14]):
        if element == -1:
            state |= 1 << (13 - i)
    out = []
    for _ in range(count):
        bit = ((state >> 13) ^ (state >> 14)) & 1
        out.append(bit)
        state = ((state << 1) | bit) & 0x7FFF
    return np.array(out, dtype=np.uint8)


def bpm_demodulate(samples, code, prf, rates):
    """Recovers (position, polarity) per symbol from a clean stream."""
    z = scrambler_reference(code, sum(BURST_CHIPS[(prf, r)] for r in rates))
    start = 0
    index = 0
    decoded = []
    for rate in rates:
        length = SYMBOL_SAMPLES[rate]
        chips = BURST_CHIPS[(prf, rate)]
        symbol = samples[start:start + length]
        busy = np.flatnonzero(symbol)
        ok = len(busy) == chips and busy[-1] - busy[0] == chips - 1
        position = int(busy[0] >= length // 2)
        hop = (busy[0] - position * length // 2) // chips
        expected_hop = int(z[index]) if HOPS[prf] == 2 else 0
        signs = (symbol[busy] < 0).astype(np.uint8) ^ z[index:index + chips]
        ok = ok and hop == expected_hop and len(set(signs.tolist())) == 1
        decoded.append((position, int(signs[0]), ok))
        start += length
        index += chips
    return decoded


# ----------------------------------------------------------------------------
# CRC-16
# ----------------------------------------------------------------------------

def test_crc():
    check("crc check string",
          coding.crc16(coding.octets_to_bits(b"123456789")) == 0x2189)
    rng = random.Random(11)
    for length in (0, 1, 2, 17, 200):
        data = bytes(rng.randrange(256) for _ in range(length))
        bits = coding.octets_to_bits(data)
        crc = coding.crc16(bits)
        residue = coding.crc16(np.concatenate([bits, coding.int_to_bits(crc, 16)]))
        check("crc residue", residue == 0, f"length {length}")
    for length in range(0, air.LEN_MAX + 1, 97):
        for rate in (air.RATE_LOW, air.RATE_HIGH):
            check("phr crc", coding.crc16(air.phr_bits(length, rate)) == 0)


# ----------------------------------------------------------------------------
# Convolutional code
# ----------------------------------------------------------------------------

def test_conv():
    rng = np.random.default_rng(12)
    for length in (1, 7, 32, 500):
        bits = rng.integers(0, 2, length)
        position, polarity = coding.conv_encode(bits)
        ref_position, ref_polarity = conv_reference(bits)
        check("conv position", list(position) == ref_position, f"length {length}")
        check("conv polarity", list(polarity) == ref_polarity, f"length {length}")
    position, polarity = coding.conv_encode([1])
    check("conv impulse 133", "".join(map(str, position)) == "1011011")
    check("conv impulse 171", "".join(map(str, polarity)) == "1111001")


# ----------------------------------------------------------------------------
# Reed-Solomon
# ----------------------------------------------------------------------------

def test_rs():
    import galois
    import reedsolo

    field = galois.GF(2**6, irreducible_poly="x^6 + x + 1")
    code = galois.ReedSolomon(63, 55, c=1, field=field, systematic=True)
    codec = reedsolo.RSCodec(nsym=8, nsize=63, c_exp=6, prim=0x43,
                             fcr=1, generator=2)
    check("galois generator", list(code.generator_poly.coeffs) == coding.RS_GENERATOR)

    rng = random.Random(13)
    for length in (1, 2, 20, 54, 55):
        message = [rng.randrange(64) for _ in range(length)]
        parity = coding.rs_parity(message)
        expected = [int(v) for v in code.encode(field(message))]
        check("rs vs galois", message + parity == expected, f"k {length}")
        expected = list(codec.encode(bytearray(message)))
        check("rs vs reedsolo", message + parity == expected, f"k {length}")

        codeword = message + parity
        for root in range(1, 9):
            value = 0
            for symbol in codeword:
                value = coding.gf_mul(value, coding.GF_EXP[root]) ^ symbol
            check("rs root", value == 0, f"alpha^{root}")

    for length in (0, 20, 127, 1023):
        data = bytes(rng.randrange(256) for _ in range(length))
        bits = coding.octets_to_bits(data)
        bits = np.concatenate([bits, coding.int_to_bits(coding.crc16(bits), 16)])
        symbols = coding.bits_to_symbols(bits)
        coded = air.payload_bits(data)
        expected = coding.symbols_to_bits(list(codec.encode(bytearray(symbols))))
        check("payload rs vs reedsolo", np.array_equal(coded, expected),
              f"length {length}")
        check("payload symbols",
              len(coded) + 6 == payload_symbol_count(length)
              and air.payload_symbols(length) == payload_symbol_count(length),
              f"length {length}")


# ----------------------------------------------------------------------------
# STS keystream
# ----------------------------------------------------------------------------

def test_keystream():
    from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

    key = 0x000102030405060708090A0B0C0D0E0F
    iv = 0x00112233445566778899AABBCCDDEEFF
    bits = air.sts_keystream(key, iv, 0, 128)
    check("aes fips 197 block",
          bytes(np.packbits(bits)).hex() == "69c4e0d86a7b0430d8cdb78070b4c55a")

    rng = random.Random(14)
    cases = [(rng.getrandbits(128), rng.getrandbits(128), rng.getrandbits(32))
             for _ in range(4)]
    cases.append((rng.getrandbits(128), 2**128 - 40, 0))
    cases.append((rng.getrandbits(128), 2**128 - 2**32 + 7, 0xFFFFFFFF))
    for key, iv, frame in cases:
        count = 256 * 128
        start = (iv + frame * 2**32) % 2**128
        encryptor = Cipher(algorithms.AES(key.to_bytes(16, "big")),
                           modes.CTR(start.to_bytes(16, "big"))).encryptor()
        reference = np.unpackbits(np.frombuffer(encryptor.update(bytes(count // 8)),
                                                np.uint8))
        check("aes ctr vs cryptography",
              np.array_equal(air.sts_keystream(key, iv, frame, count), reference))

    key, iv = cases[0][:2]
    check("frame counter changes keystream",
          not np.array_equal(air.sts_keystream(key, iv, 5, 128),
                             air.sts_keystream(key, iv, 6, 128)))


# ----------------------------------------------------------------------------
# Tables and pulse
# ----------------------------------------------------------------------------

def test_tables():
    for length in air.CODE_LENGTHS:
        code = air.legendre_code(length)
        correlation = [sum(code[i] * code[(i + k) % length] for i in range(length))
                       for k in range(length)]
        check("legendre autocorrelation",
              correlation[0] == length - 1 and set(correlation[1:]) == {-1})
        words = air.table_words(code, 8)
        check("table round trip", air.table_elements(words, length) == code)

    words = air.table_words(air.legendre_code(31), 8)
    check("code words 31", words[:2] == [0xDFD575D4, 0x3DF7FD5D])
    check("sfd word 8",
          air.table_words([-1, 0, -1, 1, 0, 1, -1, -1], 1) == [0x0000F473])
    check("table 2'b10 reads as zero",
          air.table_elements([0b10_11_01_00], 4) == [0, 1, -1, 0])


def test_pulse():
    check("pulse peak", pulse.pulse(0.0) == 1.0)
    integers = np.arange(-10, 11)
    values = pulse.pulse(integers)
    check("pulse nyquist zeros",
          np.all(np.abs(values[integers != 0]) < 1e-12))
    near = pulse.pulse(np.array([1 - 1e-6, 1 + 1e-6, -1 + 1e-6]))
    check("pulse continuous at singularity", np.all(np.abs(near) < 1e-5))
    t = np.linspace(-9, 9, 3601)
    check("pulse symmetric", np.allclose(pulse.pulse(t), pulse.pulse(-t)))
    check("pulse span", np.all(pulse.pulse(t[np.abs(t) >= 8]) == 0))

    stream = np.zeros(64, np.int8)
    stream[20] = 1
    stream[30] = -1
    for delay in (0.0, 0.3, 5.75, 12.5):
        received = pulse.render(stream, delay, 80)
        n = np.arange(80)
        expected = pulse.pulse(n - 20 - delay) - pulse.pulse(n - 30 - delay)
        check("render", np.allclose(received, expected), f"delay {delay}")


# ----------------------------------------------------------------------------
# Frame structure in every mode
# ----------------------------------------------------------------------------

def test_frames():
    rng = random.Random(15)
    spread = {62.4: 4, 124.8: 2}
    spacing = {62.4: 8, 124.8: 4}
    modes = itertools.product((62.4, 124.8), (31, 127), (8, 16), (0, 1, 2, 4),
                              (6.8, 27.2), (None, 0, 33))
    for prf, code_len, sfd_len, segments, rate, length in modes:
        if segments == 4 and length not in (None, 33):
            continue
        code = air.legendre_code(code_len)
        sfd = [rng.choice((-1, 0, 1)) for _ in range(sfd_len)]
        sfd[0] = -1
        psr = rng.choice((32, 33, 40))
        config = dict(air.default_config(), prf=prf, code=code, psr=psr, sfd=sfd,
                      sts_segments=segments, sts_key=rng.getrandbits(128),
                      sts_iv=rng.getrandbits(128), sts_frame=rng.getrandbits(32),
                      rate=rate,
                      payload=None if length is None else bytes(
                          rng.randrange(256) for _ in range(length)))
        mode = f"{prf} {code_len} {sfd_len} {segments} {rate} {length}"
        stream, rmarker = air.frame(config)

        n_sym = code_len * spread[prf]
        check("rmarker", rmarker == (psr + sfd_len) * n_sym, mode)
        sts_len = segments * 33280 + 512 if segments else 0
        data_len = 0
        if length is not None:
            data_len = 38 * 64 + payload_symbol_count(length) * SYMBOL_SAMPLES[rate]
        check("frame length", len(stream) == rmarker + sts_len + data_len, mode)
        check("pulse values", stream.dtype == np.int8 and
              set(np.unique(stream).tolist()) <= {-1, 0, 1}, mode)

        symbol = np.zeros(n_sym, np.int8)
        symbol[::spread[prf]] = code
        expected = np.concatenate([symbol] * psr + [s * symbol for s in sfd])
        check("shr", np.array_equal(stream[:rmarker], expected), mode)

        if segments:
            region = stream[rmarker:rmarker + sts_len]
            per_segment = 32768 // spacing[prf]
            places = [512 + 33280 * g + spacing[prf] * j
                      for g in range(segments) for j in range(per_segment)]
            check("sts places", np.array_equal(np.flatnonzero(region), places), mode)
            bits = air.sts_keystream(config["sts_key"], config["sts_iv"],
                                     config["sts_frame"], len(places))
            check("sts polarity",
                  np.array_equal(region[places], np.where(bits == 1, -1, 1)), mode)

        if length is not None:
            phr_start = rmarker + sts_len
            rates = [6.8] * 38 + [rate] * payload_symbol_count(length)
            decoded = bpm_demodulate(stream[phr_start:], code, prf, rates)
            check("burst shape", all(ok for _, _, ok in decoded), mode)
            position, polarity = coding.conv_encode(air.phr_bits(length, rate))
            payload_position, payload_polarity = coding.conv_encode(
                air.payload_bits(config["payload"]))
            check("data bits",
                  [p for p, _, _ in decoded] == list(position) + list(payload_position)
                  and [q for _, q, _ in decoded] == list(polarity) + list(payload_polarity),
                  mode)


def test_appendix():
    config = dict(air.default_config(), psr=32)
    stream, _ = air.frame(config)
    check("appendix lanes",
          air.lane_words(stream[:32]) == [0x0100, 0x0301, 0x0101, 0x0103])
    check("appendix first samples",
          np.array_equal(stream[:32:4], air.legendre_code(31)[:8]))

    sts_config = dict(config, sts_segments=1,
                      sts_key=0x000102030405060708090A0B0C0D0E0F,
                      sts_iv=0x00112233445566778899AABBCCDDEEFF)
    stream, rmarker = air.frame(sts_config)
    first = stream[rmarker + 512:rmarker + 512 + 64:8]
    check("appendix sts pulses",
          first.tolist() == [1, -1, -1, 1, -1, 1, 1, -1])

    data = bytes(range(20))
    phr = air.phr_bits(20, air.RATE_LOW)
    check("appendix phr", coding.bits_to_int(phr[:16]) == 0x0014 and
          coding.bits_to_int(phr[16:]) == 0xF2F1)
    check("appendix payload crc",
          coding.crc16(coding.octets_to_bits(data)) == 0xA185)
    symbols = coding.bits_to_symbols(air.payload_bits(data))
    check("appendix rs parity", symbols[30:] == [21, 14, 47, 0, 59, 31, 27, 47])

    data_config = dict(config, payload=data)
    stream, _ = air.frame(data_config)
    phr_start = air.layout(data_config)["phr"]
    check("appendix phr samples", phr_start == 4960 and len(stream) == 22368 and
          stream[phr_start + 8:phr_start + 16].tolist() == [-1, 1, 1, -1, -1, 1, -1, -1]
          and stream[phr_start + 64:phr_start + 72].tolist() == [1, 1, 1, -1, 1, 1, 1, -1])



def test_scrambler():
    period = 2**15 - 1
    z = coding.scrambler([1] + [0] * 14, 2 * period)
    check("scrambler period", np.array_equal(z[:period], z[period:]))
    for divisor in (7, 31, 151):
        short = period // divisor
        check("scrambler not shorter", not np.array_equal(z[:short], z[short:2 * short]))


def main():
    for test in (test_crc, test_conv, test_rs, test_keystream, test_tables,
                 test_pulse, test_frames, test_appendix, test_scrambler):
        try:
            test()
        except Exception as error:
            check(test.__name__, False, f"raised {error!r}")
    print(f"{results['passed']} passed, {results['failed']} failed")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
