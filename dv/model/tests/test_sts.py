#!/usr/bin/env python3
# ============================================================================
# test_sts.py : self-test of the STS model
# ============================================================================

import os
import random
import sys

import numpy as np
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import air, check_sts, pulse, sts  # noqa: E402

results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
    else:
        results["failed"] += 1
        print(f"FAIL {name} {detail}")


# ----------------------------------------------------------------------------
# Keystream against AES-CTR of the cryptography package
# ----------------------------------------------------------------------------

def ctr_reference(key, iv, frame, bits):
    start = (iv + frame * 2**32) % 2**128
    encryptor = Cipher(algorithms.AES(key.to_bytes(16, "big")),
                       modes.CTR(start.to_bytes(16, "big"))).encryptor()
    stream = encryptor.update(bytes(bits // 8)) + encryptor.finalize()
    return np.unpackbits(np.frombuffer(stream, np.uint8))


def test_keystream():
    key = sts.words_to_int([0x0C0D0E0F, 0x08090A0B, 0x04050607, 0x00010203])
    iv = sts.words_to_int([0xCCDDEEFF, 0x8899AABB, 0x44556677, 0x00112233])
    check("register packing", key == 0x000102030405060708090A0B0C0D0E0F
          and sts.int_to_words(iv) == [0xCCDDEEFF, 0x8899AABB, 0x44556677, 0x00112233])
    check("appendix block 0", sts.keystream_blocks(key, iv, 0, 1).hex()
          == "69c4e0d86a7b0430d8cdb78070b4c55a")
    check("appendix first pulses", sts.polarities(key, iv, 0, 8).tolist()
          == [1, -1, -1, 1, -1, 1, 1, -1])

    rng = random.Random(31)
    cases = [(rng.getrandbits(128), rng.getrandbits(128), rng.getrandbits(32))
             for _ in range(5)]
    cases += [(rng.getrandbits(128), 0, 0),
              (rng.getrandbits(128), 2**128 - 1, 0),
              (rng.getrandbits(128), 2**128 - 2**32 + 3, 0xFFFFFFFF),
              (rng.getrandbits(128), 0xFFFFFFF0, 1)]
    for key, iv, frame in cases:
        for prf in (0, 1):
            bits = 4 * sts.pulses_per_segment(prf)
            check("keystream vs cryptography ctr",
                  np.array_equal(sts.keystream(key, iv, frame, bits),
                                 ctr_reference(key, iv, frame, bits)),
                  f"key {key:032x} iv {iv:032x} frame {frame} prf {prf}")
        check("keystream vs air model",
              np.array_equal(sts.keystream(key, iv, frame, 4096),
                             air.sts_keystream(key, iv, frame, 4096)))

    # a frame counter step moves the keystream by 2^32 blocks, never by one block
    key, iv = cases[0][:2]
    check("frame counters differ",
          not np.array_equal(sts.keystream(key, iv, 7, 128), sts.keystream(key, iv, 8, 128)))
    check("next block is not the next frame",
          not np.array_equal(sts.keystream(key, iv, 8, 128),
                             sts.keystream(key, iv, 7, 256)[128:]))


# ----------------------------------------------------------------------------
# Pulse placement against the air model
# ----------------------------------------------------------------------------

def test_placement():
    for prf_field, prf in ((0, air.PRF_LOW), (1, air.PRF_HIGH)):
        per_segment = sts.pulses_per_segment(prf_field)
        check("pulses per segment", per_segment == {0: 4096, 1: 8192}[prf_field])
        check("blocks per segment", per_segment // 128 == {0: 32, 1: 64}[prf_field])
        for segments in (1, 2, 4):
            config = air.default_config()
            config.update(prf=prf, sts_segments=segments, sts_key=0x1234, sts_iv=0xABCD,
                          sts_frame=3)
            stream = air.sts(config)
            offsets = sts.pulse_offsets(prf_field, segments)
            check("sts length", len(stream) == sts.sts_length(segments))
            check("sts pulses placed", np.array_equal(np.flatnonzero(stream), offsets),
                  f"prf {prf} segments {segments}")
            check("sts polarities", np.array_equal(
                stream[offsets], sts.polarities(0x1234, 0xABCD, 3, len(offsets))))
            check("last pulse", sts.last_pulse_offset(prf_field, segments)
                  == 512 + 33280 * (segments - 1) + 32768 - sts.SPACING[prf_field])
    check("segment codes", [sts.segment_count(v) for v in range(4)] == [0, 1, 2, 4])


# ----------------------------------------------------------------------------
# Float STS CIR
# ----------------------------------------------------------------------------

def test_cir():
    rng = np.random.default_rng(32)
    for prf_field in (0, 1):
        signs = sts.polarities(0x55, 0x66, 9, sts.pulses_per_segment(prf_field))
        offsets = sts.pulse_offsets(prf_field, 1)
        stream = np.zeros(sts.sts_length(1), dtype=float)
        stream[offsets] = signs
        delay = 20.0 + rng.random()
        received = pulse.render(stream, delay) * np.exp(1j * 0.7)
        received = received + 0.5 * (rng.standard_normal(len(received))
                                     + 1j * rng.standard_normal(len(received)))
        honest = sts.cir(received, 0, prf_field, 1, signs, 0)
        peak = int(np.argmax(np.abs(honest)))
        check("sts cir peak at the delay", abs(peak - delay) <= 1.0,
              f"prf {prf_field} peak {peak} delay {delay:.2f}")

        # wrong polarities leave no peak above the noise of the correlation
        forged = sts.cir(received, 0, prf_field, 1, rng.choice([-1, 1], len(signs)), 0)
        check("forged cir stays low", np.max(np.abs(forged)) < 0.2 * np.abs(honest[peak]),
              f"prf {prf_field}")


# ----------------------------------------------------------------------------
# Bit-exact STS CIR against the float one
# ----------------------------------------------------------------------------

def unit_cycles(samples, first_tag, slips):
    cycles = []
    for index in range(len(samples) // 8):
        tag = first_tag + index
        lanes = samples[8 * index:8 * index + 8]
        slip = slips.get(tag)
        cycles.append({"tag": tag, "slip": int(slip is not None),
                       "skip": slip[0] if slip else 0, "lane": slip[1] if slip else 0,
                       "i": np.stack([lanes.real, -lanes.real]).astype(np.int64),
                       "q": np.stack([lanes.imag, lanes.imag]).astype(np.int64)})
    return cycles


def test_bit_exact():
    rng = np.random.default_rng(33)
    for prf, segments, offset in ((0, 1, -20), (1, 2, 5), (0, 4, -40)):
        count = segments * sts.pulses_per_segment(prf)
        bits = sts.keystream(0x77, 0x88, 2, count)
        signs = 1 - 2 * bits.astype(np.int64)
        length = 64 * ((sts.sts_length(segments) + 4000) // 64)
        rmarker = 803
        samples = (rng.integers(-40, 41, length) + 1j * rng.integers(-40, 41, length))
        place = rmarker + sts.pulse_offsets(prf, segments) + offset + 17
        samples[place] += 60 * signs
        cycles = unit_cycles(samples, 0, {})
        tap_i, tap_q, saturated = check_sts.sts_cir(cycles, rmarker, prf, segments, offset, bits)
        reference = sts.cir(samples, rmarker, prf, segments, signs, offset)
        label = f"prf {prf} segments {segments} offset {offset}"
        check("bit-exact cir equals the float cir without slips",
              np.array_equal(tap_i[:, 0], reference.real.astype(np.int64))
              and np.array_equal(tap_q[:, 0], reference.imag.astype(np.int64))
              and np.array_equal(tap_i[:, 1], -tap_i[:, 0]) and not saturated, label)
        check("bit-exact cir peak", int(np.argmax(np.abs(tap_i[:, 0] + 1j * tap_q[:, 0]))) == 17,
              label)

        # a REPEAT after the RMARKER moves every later sample one tap earlier
        slip_tag = (rmarker + sts.GAP) // 8 + 40
        slipped = check_sts.sts_cir(unit_cycles(samples, 0, {slip_tag: (0, 3)}), rmarker, prf,
                                    segments, offset, bits)
        check("repeat slip moves the peak", int(np.argmax(np.abs(
            slipped[0][:, 0] + 1j * slipped[1][:, 0]))) == 16, label)

        # a slip at or before the RMARKER is left to the SFD unit
        early = check_sts.sts_cir(unit_cycles(samples, 0, {rmarker // 8 - 2: (1, 0)}), rmarker,
                                  prf, segments, offset, bits)
        check("slip before the RMARKER not taken", np.array_equal(early[0], tap_i), label)

        # a SKIP on lane 0 after a marker on lane 7: after it unless sfd_rmarker_skip says
        # that the SKIP hit the marker's own sample and moved it there
        lane7 = 8 * (rmarker // 8) + 7
        plain = check_sts.sts_cir(unit_cycles(samples, 0, {}), lane7, prf, segments, offset,
                                  bits)
        boundary = {lane7 // 8 + 1: (1, 0)}
        inside = check_sts.sts_cir(unit_cycles(samples, 0, boundary), lane7, prf, segments,
                                   offset, bits, skip=1)
        after = check_sts.sts_cir(unit_cycles(samples, 0, boundary), lane7, prf, segments,
                                  offset, bits, skip=0)
        check("SKIP at the boundary B not taken with sfd_rmarker_skip",
              np.array_equal(inside[0], plain[0]), label)
        check("SKIP one sample after the marker taken without sfd_rmarker_skip",
              not np.array_equal(after[0], plain[0]), label)

    # full-scale aligned pulses saturate at 2^23 - 1
    count = 4 * sts.pulses_per_segment(1)
    bits = sts.keystream(0x99, 0xAA, 0, count)
    length = 64 * ((sts.sts_length(4) + 2000) // 64)
    samples = np.zeros(length, dtype=complex)
    samples[100 + sts.pulse_offsets(1, 4) + 3] = 511 * (1 - 2 * bits.astype(np.int64))
    tap_i, _, saturated = check_sts.sts_cir(unit_cycles(samples, 0, {}), 100, 1, 4, 0, bits)
    check("saturation", saturated and tap_i[3, 0] == 2**23 - 1 and tap_i[3, 1] == -2**23)


def main():
    for test in (test_keystream, test_placement, test_cir, test_bit_exact):
        try:
            test()
        except Exception as error:
            check(test.__name__, False, f"raised {error!r}")
    print(f"{results['passed']} passed, {results['failed']} failed")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
