#!/usr/bin/env python3
# ============================================================================
# test_sts_trust.py : STS trust and agreement rates at the reset values
# ============================================================================

import hashlib
import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import fp, pulse, sts  # noqa: E402

# Target conditions of the end-to-end bench
AMPLITUDE = 16.0
TARGET_ACC = 48
CODE_WEIGHT = 126
TARGET_PNR_DB = 30.0
LOW_PNR_DB = TARGET_PNR_DB - 6.0
PEAK_TAP = 48
CHAINS = 2

# Reset values of FP_CFG and STS_CFG
FP_NOISE = 48
FP_PEAK = 64
STS_OFFSET = -16
STS_MARGIN = 32
STS_PNR = 160

# Cases
SEGMENTS = (1, 2, 4)
ECHO_SPACING = 8
ECHO_CHANCE = 0.7
SHIFTS = (-6, 6)
QUIET_SIGMA = 0.5
FORGED_PNR_DB = (TARGET_PNR_DB, TARGET_PNR_DB + 18.0, None)
GENUINE_FRAMES = 500
LOW_FRAMES = 150
FORGED_FRAMES = 150
SHIFTED_FRAMES = 40

# Required rates
FALSE_ALARM_MAX = 0.001
FORGED_PASS_MAX = 0.02

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def generator_of(name):
    """Random generator of a named case, fixed across runs."""
    return np.random.default_rng(int(hashlib.sha256(name.encode()).hexdigest()[:16], 16))


# ----------------------------------------------------------------------------
# Channel and CIRs
# ----------------------------------------------------------------------------

def sample_sigma(pnr_db):
    """Noise per sample and component that gives the preamble CIR this PNR."""
    return AMPLITUDE * math.sqrt(TARGET_ACC * CODE_WEIGHT / 2.0) / 10.0 ** (pnr_db / 20.0)


def draw_paths(generator, prf, frames, echoes):
    """(position, complex gain) per path: a first path in the coarse slot, then echoes."""
    slot = 4 if prf == 0 else 2
    first = generator.uniform(-0.5, slot - 0.5, frames)
    paths = [(first, np.exp(2j * np.pi * generator.uniform(size=frames)))]
    if echoes:
        for k in (1, 2):
            present = generator.uniform(size=frames) < ECHO_CHANCE
            gain = present * generator.uniform(size=frames)
            paths.append((first + ECHO_SPACING * k,
                          gain * np.exp(2j * np.pi * generator.uniform(size=frames))))
    return paths


def correlations(generator, prf, segments, frames, forged, reach):
    """Sum over the pulses of each segment of s_m t_(m+k), for k = -reach to reach.

    s is the receiver's keystream and t the sender's, the same one unless forged.
    """
    count = sts.pulses_per_segment(prf)
    out = np.zeros((frames, 2 * reach + 1))
    for _ in range(segments):
        own = 2 * generator.integers(0, 2, (frames, count), dtype=np.int32) - 1
        sent = 2 * generator.integers(0, 2, (frames, count), dtype=np.int32) - 1 if forged else own
        for k in range(-reach, reach + 1):
            if k >= 0:
                out[:, k + reach] += np.einsum("ij,ij->i", own[:, :count - k], sent[:, k:])
            else:
                out[:, k + reach] += np.einsum("ij,ij->i", own[:, -k:], sent[:, :count + k])
    return out


def noise(generator, sigma, shape):
    return sigma * (generator.standard_normal(shape) + 1j * generator.standard_normal(shape))


def sts_taps(generator, prf, segments, paths, sigma, forged, shift):
    """STS CIR of the selected chain, taps 0 to 63, before rounding.

    Tap t sees every path copy that lies k pulses away, weighted by the
    correlation of the two keystreams at that lag.
    """
    spacing = sts.SPACING[prf]
    frames = len(paths[0][0])
    reach = sts.CIR_TAPS // spacing + 2
    weights = correlations(generator, prf, segments, frames, forged, reach)
    taps = np.arange(sts.CIR_TAPS)
    phase = np.exp(2j * np.pi * generator.uniform(size=frames))
    values = np.zeros((frames, sts.CIR_TAPS), dtype=complex)
    for k in range(-reach, reach + 1):
        for position, gain in paths:
            lag = taps[None, :] + STS_OFFSET + shift - position[:, None] - k * spacing
            values += (weights[:, k + reach] * gain * phase)[:, None] * pulse.pulse(lag)
    pulses = segments * sts.pulses_per_segment(prf)
    return AMPLITUDE * values + noise(generator, sigma * math.sqrt(pulses), values.shape)


def preamble_taps(generator, paths, sigma):
    """Preamble CIRs of both chains, taps 0 to PEAK_TAP + 8."""
    frames = len(paths[0][0])
    taps = np.arange(PEAK_TAP + 9)
    accumulated = TARGET_ACC * CODE_WEIGHT
    chains = []
    for _ in range(CHAINS):
        phase = np.exp(2j * np.pi * generator.uniform(size=frames))
        values = np.zeros((frames, len(taps)), dtype=complex)
        for position, gain in paths:
            values += (gain * phase)[:, None] * pulse.pulse(taps[None, :] - PEAK_TAP
                                                           - position[:, None])
        chains.append(AMPLITUDE * accumulated * values
                      + noise(generator, sigma * math.sqrt(accumulated), values.shape))
    return chains


def integer_taps(values):
    return np.round(values.real).astype(int).tolist(), np.round(values.imag).astype(int).tolist()


# ----------------------------------------------------------------------------
# Frames through the bit-exact first paths and the agreement rule
# ----------------------------------------------------------------------------

def run_case(generator, prf, segments, frames, pnr_db, echoes, forged=False, shift=0):
    """Verdicts of the frames of one case: (STS_VALID, d, trusted) per frame."""
    sigma = QUIET_SIGMA if pnr_db is None else sample_sigma(pnr_db)
    paths = draw_paths(generator, prf, frames, echoes)
    sts_values = sts_taps(generator, prf, segments, paths, sigma, forged, shift)
    preamble = preamble_taps(generator, paths, sigma)
    verdicts = []
    for f in range(frames):
        cirs = [integer_taps(chain[f]) for chain in preamble]
        first = fp.first_path(cirs, 0, PEAK_TAP, FP_NOISE, FP_PEAK, 0)
        taps_i, taps_q = integer_taps(sts_values[f])
        search = fp.sts_first_path(taps_i, taps_q, PEAK_TAP, STS_OFFSET, FP_NOISE, FP_PEAK, 0)
        result = fp.sts_agreement(search, first["fp_index"], 0, 0, STS_MARGIN, STS_PNR)
        verdicts.append((result["agrees"], result["d"], result["trusted"]))
    return verdicts


def rate(count, total):
    return f"{count:4d} / {total:4d}  {100.0 * count / total:6.2f} %"


def summary(kind, prf, segments, condition, channel, verdicts):
    """Table row: frames, untrusted, trusted beyond the margin, STS_VALID set, worst abs(d)."""
    untrusted = sum(1 for _, _, trusted in verdicts if not trusted)
    beyond = sum(1 for valid, _, trusted in verdicts if trusted and not valid)
    valid = sum(1 for v, _, _ in verdicts if v)
    worst = max((abs(d) for v, d, _ in verdicts if v), default=None)
    return (kind, prf, segments, condition, channel, len(verdicts), untrusted, beyond, valid, worst)


# ----------------------------------------------------------------------------
# Rule on hand-built CIRs
# ----------------------------------------------------------------------------

def rule_cir(peak, sidelobes, peak_at=16):
    """Magnitudes of a CIR with I only: the peak and seven sidelobe taps."""
    taps = [0] * sts.CIR_TAPS
    taps[peak_at] = peak
    others = [t for t in range(peak_at % 8, sts.CIR_TAPS, 8) if t != peak_at]
    for tap, value in zip(others, sidelobes):
        taps[tap] = value
    return taps


def check_rule():
    peak = 1000
    base = {"edge": 8, "peak": peak, "peak_at": 16, "noise": 0, "fp_sts_index": 6144}

    def trusted(sidelobes, pnr=STS_PNR, **fields):
        search = dict(base, mags=rule_cir(peak, sidelobes), **fields)
        return fp.sts_agreement(search, 6144, 0, 0, STS_MARGIN, pnr)["trusted"]

    # two echoes as strong as the peak cost no trust, a third one does
    expect("rule: two echoes", trusted([1000, 1000, 0, 0, 0, 0, 0]), "not trusted")
    expect("rule: three echoes", not trusted([1000, 1000, 1000, 0, 0, 0, 0]), "trusted")

    # inclusive limits: 40 x 1000 = 160 x 250, and 40 x 1000 + 5 x 160 x 100 = 160 x 750
    expect("rule: S_side at the limit", trusted([50] * 5 + [900, 800], 160), "not trusted")
    expect("rule: S_side above", not trusted([50] * 4 + [51, 900, 800], 160), "trusted")
    expect("rule: noise at the limit", trusted([150] * 5 + [900, 800], 160, noise=100),
           "not trusted")
    expect("rule: noise above", not trusted([150] * 4 + [151, 900, 800], 160, noise=100),
           "trusted")

    # the peak must be five times the noise floor
    expect("rule: floor at the limit", trusted([0] * 7, noise=200), "not trusted")
    expect("rule: floor above", not trusted([0] * 7, noise=201), "trusted")

    # no edge is never trusted
    expect("rule: no edge", not trusted([0] * 7, edge=None), "trusted")

    # margin inclusive at 8 x MARGIN, d in 19 bits with the residuals
    search = dict(base, mags=rule_cir(peak, [0] * 7))
    for index, agrees in ((6144 + 256, True), (6144 + 257, False), (6144 - 256, True)):
        result = fp.sts_agreement(dict(search, fp_sts_index=index), 6144, 0, 0, 32, STS_PNR)
        expect(f"rule: d {index - 6144}", result["agrees"] == agrees, str(result))
    result = fp.sts_agreement(search, 6144, -100, 100, 32, STS_PNR)
    expect("rule: residuals", result["d"] == -200, str(result["d"]))
    result = fp.sts_agreement(dict(search, fp_sts_index=0), 65535, 0, 32767, 32, STS_PNR)
    expect("rule: 19-bit wrap", result["d"] == fp.signed(-98302, 19), str(result["d"]))

    # the class form of S_side: class sum less its three largest values
    generator = generator_of("rule")
    for _ in range(2000):
        mags = generator.integers(0, 1 << 24, sts.CIR_TAPS)
        mags[generator.integers(0, 64, 4)] = mags.max()
        mags = mags.tolist()
        peak_at = mags.index(max(mags))
        members = sorted(mags[peak_at % 8::8])
        expect("rule: class form", fp.sidelobe_sum(mags, peak_at) == sum(members[:5]),
               str(mags))


# ----------------------------------------------------------------------------
# Rates
# ----------------------------------------------------------------------------

def prf_name(prf):
    return "62.4" if prf == 0 else "124.8"


def main():
    started = time.process_time()
    check_rule()
    rows = []

    # genuine STS, per segment count at the target PNR
    for segments in SEGMENTS:
        alarms = 0
        total = 0
        for prf in (0, 1):
            for echoes in (False, True):
                generator = generator_of(f"genuine-{prf_name(prf)}-{segments}-{echoes}")
                verdicts = run_case(generator, prf, segments, GENUINE_FRAMES, TARGET_PNR_DB,
                                    echoes)
                clear = sum(1 for valid, _, _ in verdicts if not valid)
                rows.append(summary("genuine", prf, segments, f"{TARGET_PNR_DB:.0f} dB",
                                    "echoes" if echoes else "LOS", verdicts))
                alarms += clear
                total += len(verdicts)
        expect(f"genuine false alarms, {segments} segments", alarms <= FALSE_ALARM_MAX * total,
               rate(alarms, total))

    # genuine STS 6 dB below the target
    for segments in SEGMENTS:
        for prf in (0, 1):
            for echoes in (False, True):
                generator = generator_of(f"low-{prf_name(prf)}-{segments}-{echoes}")
                verdicts = run_case(generator, prf, segments, LOW_FRAMES, LOW_PNR_DB, echoes)
                rows.append(summary("genuine", prf, segments, f"{LOW_PNR_DB:.0f} dB",
                                    "echoes" if echoes else "LOS", verdicts))

    # forged STS at the target PNR and without noise
    for segments in SEGMENTS:
        for prf in (0, 1):
            for pnr_db in FORGED_PNR_DB:
                generator = generator_of(f"forged-{prf_name(prf)}-{segments}-{pnr_db}")
                verdicts = run_case(generator, prf, segments, FORGED_FRAMES, pnr_db, True,
                                    forged=True)
                passed = sum(1 for valid, _, _ in verdicts if valid)
                condition = "no noise" if pnr_db is None else f"{pnr_db:.0f} dB"
                rows.append(summary("forged", prf, segments, condition, "echoes", verdicts))
                expect(f"forged STS_VALID, {prf_name(prf)} MHz, {segments} segments, {condition}",
                       passed <= FORGED_PASS_MAX * len(verdicts), rate(passed, len(verdicts)))

    # genuine STS shifted against the preamble
    for segments in SEGMENTS:
        for prf in (0, 1):
            for shift in SHIFTS:
                generator = generator_of(f"shifted-{prf_name(prf)}-{segments}-{shift}")
                verdicts = run_case(generator, prf, segments, SHIFTED_FRAMES, TARGET_PNR_DB,
                                    False, shift=shift)
                passed = sum(1 for valid, _, _ in verdicts if valid)
                rows.append(summary(f"shifted {shift:+d}", prf, segments,
                                    f"{TARGET_PNR_DB:.0f} dB", "LOS", verdicts))
                expect(f"shifted {shift:+d} STS_VALID, {prf_name(prf)} MHz, {segments} segments",
                       passed == 0, rate(passed, len(verdicts)))

    print(f"{'STS':11s} {'PRF':>6s} {'segs':>4s} {'PNR':>9s} {'channel':8s} {'frames':>6s} "
          f"{'untrusted':>9s} {'beyond':>6s} {'valid':>5s} {'abs(d)':>6s}")
    for kind, prf, segments, condition, channel, frames, untrusted, beyond, valid, worst in rows:
        print(f"{kind:11s} {prf_name(prf):>6s} {segments:4d} {condition:>9s} {channel:8s} "
              f"{frames:6d} {untrusted:9d} {beyond:6d} {valid:5d} "
              f"{'-' if worst is None else worst:>6}")
    print(f"CPU {time.process_time() - started:.1f} s")

    for line in failures:
        print("FAIL " + line)
    print("test_sts_trust: " + ("PASS" if not failures else f"{len(failures)} failures"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
