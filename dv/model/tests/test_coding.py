#!/usr/bin/env python3
# ============================================================================
# test_coding.py : self-test of the decoder and data receiver models
# ============================================================================

import itertools
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import air, coding, data  # noqa: E402

results = {"passed": 0, "failed": 0}


def check(name, condition, detail=""):
    if condition:
        results["passed"] += 1
    else:
        results["failed"] += 1
        print(f"FAIL {name} {detail}")


# ----------------------------------------------------------------------------
# Plain references
# ----------------------------------------------------------------------------

def encode_plain(bits):
    """Shift register with u_k in bit 0, outputs by parity of the taps."""
    register = 0
    out = []
    for bit in list(bits) + [0] * 6:
        register = ((register << 1) | int(bit)) & 0x7F
        taps_133 = (1, 0, 1, 1, 0, 1, 1)
        taps_171 = (1, 1, 1, 1, 0, 0, 1)
        history = [(register >> d) & 1 for d in range(7)]
        out.append((sum(t * h for t, h in zip(taps_133, history)) % 2,
                    sum(t * h for t, h in zip(taps_171, history)) % 2))
    return out


def score(coded, soft):
    return sum((1 - 2 * p) * sp + (1 - 2 * q) * sq for (p, q), (sp, sq) in zip(coded, soft))


def viterbi_plain(soft):
    """Survivor paths kept whole in a dictionary keyed by the last six bits."""
    survivors = {(0,) * 6: (0.0, [])}
    for sp, sq in soft:
        following = {}
        for history, (metric, path) in survivors.items():
            for bit in (0, 1):
                window = (bit,) + history
                p = window[0] ^ window[2] ^ window[3] ^ window[5] ^ window[6]
                q = window[0] ^ window[1] ^ window[2] ^ window[3] ^ window[6]
                candidate = metric + (1 - 2 * p) * sp + (1 - 2 * q) * sq
                key = window[:6]
                if key not in following or candidate > following[key][0]:
                    following[key] = (candidate, path + [bit])
        survivors = following
    return survivors[(0,) * 6][1][:-6]


# ----------------------------------------------------------------------------
# Viterbi
# ----------------------------------------------------------------------------

def test_viterbi():
    rng = np.random.default_rng(21)
    for length in (1, 5, 40, 300):
        bits = rng.integers(0, 2, length)
        position, polarity = coding.conv_encode(bits)
        check("encoder vs plain", list(zip(position, polarity)) == encode_plain(bits),
              f"length {length}")
        clean = coding.viterbi_decode(1 - 2.0 * position, 1 - 2.0 * polarity)
        check("viterbi noiseless", np.array_equal(clean, bits), f"length {length}")

    # maximum likelihood over every message of up to ten bits
    for length in (3, 6, 10):
        messages = [np.array(m) for m in itertools.product((0, 1), repeat=length)]
        encoded = [encode_plain(m) for m in messages]
        for trial in range(6):
            soft = rng.normal(0.0, 1.5, (length + 6, 2)) + (1 - 2.0 * np.array(encoded[trial]))
            best = max(range(len(messages)), key=lambda i: score(encoded[i], soft))
            decoded = coding.viterbi_decode(soft[:, 0], soft[:, 1])
            check("viterbi vs exhaustive search", np.array_equal(decoded, messages[best]),
                  f"length {length} trial {trial}")

    # long blocks against the plain decoder, noisy enough to leave errors
    for length, sigma in ((200, 0.8), (200, 1.2), (600, 1.0)):
        bits = rng.integers(0, 2, length)
        position, polarity = coding.conv_encode(bits)
        soft = np.stack([1 - 2.0 * position, 1 - 2.0 * polarity], axis=1)
        soft += rng.normal(0.0, sigma, soft.shape)
        decoded = coding.viterbi_decode(soft[:, 0], soft[:, 1])
        check("viterbi vs plain decoder",
              list(decoded) == viterbi_plain([tuple(s) for s in soft]),
              f"length {length} sigma {sigma}")


# ----------------------------------------------------------------------------
# RS decoder
# ----------------------------------------------------------------------------

def test_rs_decoder():
    import galois
    import reedsolo

    field = galois.GF(2**6, irreducible_poly="x^6 + x + 1")
    code = galois.ReedSolomon(63, 55, c=1, field=field, systematic=True)
    codec = reedsolo.RSCodec(nsym=8, nsize=63, c_exp=6, prim=0x43, fcr=1, generator=2)
    rng = random.Random(22)

    for length in (1, 7, 30, 55):
        for errors in range(0, 9):
            for trial in range(4):
                message = [rng.randrange(64) for _ in range(length)]
                codeword = message + coding.rs_parity(message)
                received = list(codeword)
                for place in rng.sample(range(len(codeword)), errors):
                    received[place] ^= rng.randrange(1, 64)
                corrected, count = coding.rs_decode_block(received)
                label = f"k {length} errors {errors} trial {trial}"

                decoded, found = code.decode(field(received), return_errors=True)
                galois_ok = int(found) >= 0
                check("rs failure vs galois", (count is not None) == galois_ok, label)
                if galois_ok and count is not None:
                    check("rs message vs galois",
                          corrected[:length] == [int(v) for v in decoded], label)
                    check("rs count vs galois", count == int(found), label)

                try:
                    message_rs, _, places = codec.decode(bytearray(received))
                    reedsolo_ok = True
                except reedsolo.ReedSolomonError:
                    reedsolo_ok = False
                if errors <= 4:
                    check("rs corrects up to four", corrected == codeword and count == errors,
                          label)
                    check("reedsolo corrects up to four",
                          reedsolo_ok and list(message_rs) == message, label)
                elif count is not None:
                    check("rs miscorrection is a codeword",
                          not any(coding.rs_syndromes(corrected)) and count <= 4, label)


# ----------------------------------------------------------------------------
# Payload decode
# ----------------------------------------------------------------------------

def payload_symbols_of(payload):
    return coding.bits_to_symbols(air.payload_bits(payload))


def test_payload_decode():
    rng = random.Random(23)
    for length in (0, 1, 54, 127, 1023):
        payload = bytes(rng.randrange(256) for _ in range(length))
        coded = payload_symbols_of(payload)
        clean = data.decode_payload_bits(coding.symbols_to_bits(coded), length)
        check("payload clean", clean["octets"] == payload and clean["crc_ok"]
              and not clean["rs_failed"], f"length {length}")

        # four symbol errors in every block are corrected
        damaged = list(coded)
        start = 0
        blocks = coding.rs_block_lengths(-(-8 * (length + 2) // 6))
        for size in blocks:
            for place in rng.sample(range(size + 8), 4):
                damaged[start + place] ^= rng.randrange(1, 64)
            start += size + 8
        fixed = data.decode_payload_bits(coding.symbols_to_bits(damaged), length)
        check("payload four errors per block", fixed["octets"] == payload and fixed["crc_ok"]
              and fixed["rs_counts"] == [4] * len(blocks), f"length {length}")

        # six errors in the first block: uncorrectable or caught by the CRC
        damaged = list(coded)
        for place in rng.sample(range(blocks[0] + 8), 6):
            damaged[place] ^= rng.randrange(1, 64)
        broken = data.decode_payload_bits(coding.symbols_to_bits(damaged), length)
        check("payload beyond the limit flagged", broken["rs_failed"] or not broken["crc_ok"],
              f"length {length}")


def test_receiver():
    rng = np.random.default_rng(24)
    for prf, rate, length in itertools.product((air.PRF_LOW, air.PRF_HIGH),
                                               (air.RATE_LOW, air.RATE_HIGH), (0, 1, 127)):
        config = air.default_config()
        config.update(prf=prf, rate=rate, sts_segments=0,
                      payload=bytes(rng.integers(0, 256, length, dtype=np.uint8)))
        outcome = data.reference_link(config, 40.0, 1.0, 2.0 + 30 * rng.random(), rng)
        label = f"prf {prf} rate {rate} length {length}"
        check("receiver phr", outcome["phr"] == {"len": length, "rate": rate, "crc_ok": True},
              label)
        check("receiver payload", outcome["payload"] is not None
              and outcome["payload"]["octets"] == config["payload"]
              and outcome["payload"]["crc_ok"], label)

    # every field of the appendix example survives the round trip
    config = air.default_config()
    config.update(payload=bytes(range(20)))
    outcome = data.reference_link(config, 40.0, 0.0, 0.0, rng)
    check("receiver appendix example", outcome["phr"]["len"] == 20
          and outcome["payload"]["octets"] == bytes(range(20)))


def test_reference_snr():
    """The SNR points of the long-payload tests decode without error."""
    rng = np.random.default_rng(25)
    for rate, sigma in ((air.RATE_LOW, 10.0), (air.RATE_HIGH, 4.0)):
        config = air.default_config()
        config.update(rate=rate, payload=bytes(rng.integers(0, 256, 1023, dtype=np.uint8)))
        outcome = data.reference_link(config, 40.0, sigma, 5.37, rng)
        payload = outcome["payload"]
        check("reference link at the test SNR", outcome["phr"]["crc_ok"] and payload is not None
              and payload["octets"] == config["payload"] and not any(payload["rs_counts"]),
              f"rate {rate} sigma {sigma} ({data.snr_db(40.0, sigma):.1f} dB)")


def main():
    for test in (test_viterbi, test_rs_decoder, test_payload_decode, test_receiver,
                 test_reference_snr):
        try:
            test()
        except Exception as error:
            check(test.__name__, False, f"raised {error!r}")
    print(f"{results['passed']} passed, {results['failed']} failed")
    return 1 if results["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
