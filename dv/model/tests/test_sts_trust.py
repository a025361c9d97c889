#!/usr/bin/env python3
# ============================================================================
# test_sts_trust.py : STS trust and agreement rates at the reset values
# ============================================================================

import functools
import hashlib
import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import fp, pulse, ranging, seq, sts  # noqa: E402

# Target conditions of the end-to-end bench
AMPLITUDE = 16.0
TARGET_ACC = 48
CODE_WEIGHT = 126
TARGET_PNR_DB = 30.0
LOW_PNR_DB = TARGET_PNR_DB - 6.0
PEAK_TAP = 48
CHAINS = 2

# Reset values of FP_CFG and STS_CFG, and the smallest supported MARGIN
FP_NOISE = 48
FP_PEAK = 64
STS_OFFSET = -16
STS_MARGIN = 32
STS_MARGIN_MIN = 8
STS_PNR = 160

# Channel: offsets on a grid over the range, angles within 60 degrees, carriers of channels 5, 9
# and 3 with the CFO_CFG.SCALE that programs them
OFFSETS_PPM = (-40, -30, -20, -10, 0, 10, 20, 30, 40)
ANGLE_MAX_DEG = 60.0
CARRIERS = ((13, 19231), (16, 15625), (9, 27778))
SYMBOLS = {0: 508, 1: 254}

# Cases
SEGMENTS = (1, 2, 4)
ECHO_SPACING = 8
ECHO_CHANCE = 0.7
SHIFTS = (-6, 6)
QUIET_SIGMA = 0.5
FORGED_PNR_DB = (TARGET_PNR_DB, TARGET_PNR_DB + 18.0, None)
LOW_FRAMES = 150
FORGED_FRAMES = 150
SHIFTED_FRAMES = 40

# A genuine STS arrival must lie within one sample of the truth, the bound of the bench
ARRIVAL_BOUND = 1024
INDEX_PS = 1e12 / (1024 * 499.2e6)

# No failure in 3,000 genuine frames bounds the false-alarm rate below 0.1 % at 95 % confidence,
# since 0.999^3000 < 0.05. Each segment count takes 750 frames per PRF and channel.
GENUINE_FRAMES = 750
FALSE_ALARM_FRAMES = 3000
FORGED_PASS_MAX = 0.02

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def generator_of(name):
    """Random generator of a named case, fixed across runs."""
    return np.random.default_rng(int(hashlib.sha256(name.encode()).hexdigest()[:16], 16))


# ----------------------------------------------------------------------------
# Timing of the frames at each offset
# ----------------------------------------------------------------------------

@functools.lru_cache(maxsize=None)
def timing(prf, segments, ppm):
    """Drift terms, spans and smears of a noise-free frame at one offset.

    The smears are the residuals of the accumulated cycles at the true
    offset, and truth is the residual at the RMARKER, all in samples.
    """
    frame = ranging.TimingFrame(ppm, symbols=TARGET_ACC, symbol=SYMBOLS[prf], segments=segments)
    return {"drift_rx": frame.drift_rx, "drift_sts": frame.drift_sts,
            "span": frame.reports["res_span"], "span_sts": frame.reports["span_sts"],
            "preamble": smeared_table(frame.smear()), "sts": smeared_table(frame.smear(sts=True)),
            "truth": float(frame.truth(np.array([frame.rmarker]))[0])}


# Smeared pulses are tabulated at 1/256 sample and interpolated, within 1e-4 of the peak
PULSE_GRID = np.arange(-(pulse.SPAN + 2) * 256, (pulse.SPAN + 2) * 256 + 1) / 256.0


def smeared_table(smear):
    residuals, weights = smear
    return pulse.pulse(PULSE_GRID[:, None] - residuals[None, :]) @ weights


def shaped(lag, draws, prf, segments, kind):
    """Smeared pulse of each frame's own offset at the lags of that frame (frames x taps)."""
    out = np.zeros(lag.shape)
    for index in np.unique(draws["offsets"]):
        chosen = draws["offsets"] == index
        table = timing(prf, segments, OFFSETS_PPM[index])[kind]
        out[chosen] = np.interp(lag[chosen], PULSE_GRID, table, left=0.0, right=0.0)
    return out


# ----------------------------------------------------------------------------
# Channel and CIRs
# ----------------------------------------------------------------------------

def sample_sigma(pnr_db):
    """Noise per sample and component that gives the preamble CIR this PNR."""
    return AMPLITUDE * math.sqrt(TARGET_ACC * CODE_WEIGHT / 2.0) / 10.0 ** (pnr_db / 20.0)


def draw_frames(generator, prf, frames, echoes):
    """Paths, offset, carrier and antenna delay of each frame.

    The first path lies in the coarse slot, then come the echoes. Antenna 1,
    half a wavelength from antenna 0, sees every path later by the delay that
    the angle of arrival gives and turned by the carrier phase of that delay.
    """
    slot = 4 if prf == 0 else 2
    first = generator.uniform(-0.5, slot - 0.5, frames)
    paths = [(first, np.exp(2j * np.pi * generator.uniform(size=frames)))]
    if echoes:
        for k in (1, 2):
            present = generator.uniform(size=frames) < ECHO_CHANCE
            gain = present * generator.uniform(size=frames)
            paths.append((first + ECHO_SPACING * k,
                          gain * np.exp(2j * np.pi * generator.uniform(size=frames))))
    offsets = generator.integers(0, len(OFFSETS_PPM), frames)
    carriers = generator.integers(0, len(CARRIERS), frames)
    angle = np.radians(generator.uniform(-ANGLE_MAX_DEG, ANGLE_MAX_DEG, frames))
    ratio = np.array([CARRIERS[c][0] for c in carriers], dtype=float)
    delay = np.sin(angle) / (2 * ratio)
    return {"paths": paths, "offsets": offsets, "carriers": carriers, "delay": delay,
            "turn": np.exp(-2j * np.pi * ratio * delay), "first": first}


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


def sts_taps(generator, prf, segments, draws, sigma, forged, shift):
    """STS CIRs of both chains, taps 0 to 63, before rounding.

    Tap t sees every path copy that lies k pulses away, weighted by the
    correlation of the two keystreams at that lag, with the pulse smeared
    over the residuals of the STS.
    """
    spacing = sts.SPACING[prf]
    paths = draws["paths"]
    frames = len(paths[0][0])
    reach = sts.CIR_TAPS // spacing + 2
    weights = correlations(generator, prf, segments, frames, forged, reach)
    taps = np.arange(sts.CIR_TAPS)
    phase = np.exp(2j * np.pi * generator.uniform(size=frames))
    pulses = segments * sts.pulses_per_segment(prf)
    chains = []
    for chain in range(CHAINS):
        values = np.zeros((frames, sts.CIR_TAPS), dtype=complex)
        for k in range(-reach, reach + 1):
            for position, gain in paths:
                lag = (taps[None, :] + STS_OFFSET + shift - position[:, None] - k * spacing
                       - chain * draws["delay"][:, None])
                shape = shaped(lag, draws, prf, segments, "sts")
                scale = weights[:, k + reach] * gain * phase * draws["turn"] ** chain
                values += scale[:, None] * shape
        thermal = noise(generator, sigma * math.sqrt(pulses), values.shape)
        chains.append(AMPLITUDE * values + thermal)
    return chains


def preamble_taps(generator, prf, segments, draws, sigma):
    """Preamble CIRs of both chains, taps 0 to PEAK_TAP + 8, smeared over the accumulation."""
    paths = draws["paths"]
    frames = len(paths[0][0])
    taps = np.arange(PEAK_TAP + 9)
    accumulated = TARGET_ACC * CODE_WEIGHT
    phase = np.exp(2j * np.pi * generator.uniform(size=frames))
    chains = []
    for chain in range(CHAINS):
        values = np.zeros((frames, len(taps)), dtype=complex)
        for position, gain in paths:
            lag = taps[None, :] - PEAK_TAP - position[:, None] - chain * draws["delay"][:, None]
            shape = shaped(lag, draws, prf, segments, "preamble")
            values += (gain * phase * draws["turn"] ** chain)[:, None] * shape
        chains.append(AMPLITUDE * accumulated * values
                      + noise(generator, sigma * math.sqrt(accumulated), values.shape))
    return chains


def integer_taps(values):
    return np.round(values.real).astype(int).tolist(), np.round(values.imag).astype(int).tolist()


# ----------------------------------------------------------------------------
# Frames through the bit-exact first paths and the agreement rule
# ----------------------------------------------------------------------------

def run_case(generator, prf, segments, frames, pnr_db, echoes, margin, forged=False, shift=0):
    """Verdicts of the frames of one case: (STS_VALID, D, trusted, RX error, STS error, offset)
    per frame.

    The errors are the unrounded arrival offsets against the path at antenna 0
    at the RMARKER, in 1/1024 sample.
    """
    sigma = QUIET_SIGMA if pnr_db is None else sample_sigma(pnr_db)
    draws = draw_frames(generator, prf, frames, echoes)
    sts_values = sts_taps(generator, prf, segments, draws, sigma, forged, shift)
    preamble = preamble_taps(generator, prf, segments, draws, sigma)
    verdicts = []
    for f in range(frames):
        frame = timing(prf, segments, OFFSETS_PPM[draws["offsets"][f]])
        scale = CARRIERS[draws["carriers"][f]][1]
        cirs = [integer_taps(chain[f]) for chain in preamble]
        first = fp.first_path(cirs, 0, PEAK_TAP, FP_NOISE, FP_PEAK, frame["span"], scale)
        cirs = [integer_taps(chain[f]) for chain in sts_values]
        search = fp.sts_first_path(cirs, PEAK_TAP, STS_OFFSET, FP_NOISE, FP_PEAK,
                                   frame["span_sts"], scale)
        trusted, _ = fp.sts_trusted(search, STS_PNR)
        valid, _, difference = seq.sts_agreement(first["fp_index"], frame["drift_rx"],
                                                 search["fp_sts_index"], frame["drift_sts"],
                                                 PEAK_TAP, trusted, margin, segments)
        truth = 1024 * (draws["first"][f] + frame["truth"])
        rx_error = seq.arrival_offset(first["fp_index"], frame["drift_rx"], PEAK_TAP) - truth
        sts_error = seq.arrival_offset(search["fp_sts_index"], frame["drift_sts"], PEAK_TAP) - truth
        verdicts.append((valid, difference, trusted, rx_error, sts_error,
                         OFFSETS_PPM[draws["offsets"][f]]))
    return verdicts


def rate(count, total):
    return f"{count:4d} / {total:4d}  {100.0 * count / total:6.2f} %"


def summary(kind, prf, segments, condition, channel, margin, verdicts):
    """Table row: frames, untrusted, trusted beyond the margin, STS_VALID set, worst abs(D) of a
    valid frame, RMS errors of the RX and STS arrival offsets (1/1024 sample)."""
    untrusted = sum(1 for v in verdicts if not v[2])
    beyond = sum(1 for v in verdicts if v[2] and not v[0])
    valid = sum(1 for v in verdicts if v[0])
    worst = max((abs(v[1]) for v in verdicts if v[0]), default=None)
    rx_rms = math.sqrt(np.mean([v[3] ** 2 for v in verdicts]))
    sts_rms = math.sqrt(np.mean([v[4] ** 2 for v in verdicts if v[2]] or [math.nan]))
    return (kind, prf, segments, condition, channel, margin, len(verdicts), untrusted, beyond,
            valid, worst, rx_rms, sts_rms)


# ----------------------------------------------------------------------------
# Rule on hand-built CIRs
# ----------------------------------------------------------------------------

def rule_cir(peak, sidelobes, peak_at=16):
    """Combined magnitudes of a CIR: the peak and seven sidelobe taps."""
    taps = [0] * sts.CIR_TAPS
    taps[peak_at] = peak
    others = [t for t in range(peak_at % 8, sts.CIR_TAPS, 8) if t != peak_at]
    for tap, value in zip(others, sidelobes):
        taps[tap] = value
    return taps


def check_rule():
    peak = 1000
    base = {"edge": 8, "peak": peak, "peak_at": 16, "noise": 0}

    def trusted(sidelobes, pnr=STS_PNR, **fields):
        search = dict(base, mags=rule_cir(peak, sidelobes), **fields)
        return fp.sts_trusted(search, pnr)[0]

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

    # margin inclusive at 64 x MARGIN on the drift-corrected times
    index = 1024 * PEAK_TAP
    for sts_index, agrees in ((index + 2048, True), (index + 2049, False), (index - 2048, True)):
        valid, attack, _ = seq.sts_agreement(index, 0, sts_index, 0, PEAK_TAP, True, 32)
        expect(f"rule: D {sts_index - index}", (valid, attack) == (agrees, not agrees),
               f"{valid} {attack}")
    valid, attack, difference = seq.sts_agreement(index, -300, index + 100, 212, PEAK_TAP, True, 8)
    expect("rule: drift terms in D", difference == 612 and not valid and attack,
           f"{difference} {valid} {attack}")
    valid, attack, difference = seq.sts_agreement(index, 300, index - 100, -212, PEAK_TAP, True,
                                                  STS_MARGIN_MIN)
    expect("rule: smallest margin", difference == -612 and not valid and attack,
           f"{difference}")
    valid, attack, _ = seq.sts_agreement(index, 0, index, 0, PEAK_TAP, False, 32)
    expect("rule: untrusted is an attack", not valid and attack, f"{valid} {attack}")
    valid, attack, _ = seq.sts_agreement(index, 0, index, 0, PEAK_TAP, True, 32, segments=0)
    expect("rule: no flag without STS", not valid and not attack, f"{valid} {attack}")

    # the class form of S_side: class sum less its three largest values
    generator = generator_of("rule")
    for _ in range(2000):
        mags = generator.integers(0, 1 << 25, sts.CIR_TAPS)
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
    totals = []

    # genuine STS at the target PNR and the smallest margin, per segment count
    genuine = []
    for segments in SEGMENTS:
        alarms = 0
        total = 0
        for prf in (0, 1):
            for echoes in (False, True):
                generator = generator_of(f"genuine-{prf_name(prf)}-{segments}-{echoes}")
                verdicts = run_case(generator, prf, segments, GENUINE_FRAMES, TARGET_PNR_DB,
                                    echoes, STS_MARGIN_MIN)
                rows.append(summary("genuine", prf, segments, f"{TARGET_PNR_DB:.0f} dB",
                                    "echoes" if echoes else "LOS", STS_MARGIN_MIN, verdicts))
                alarms += sum(1 for v in verdicts if not v[0])
                total += len(verdicts)
                genuine.extend(verdicts)
        expect(f"genuine frames, {segments} segments", total >= FALSE_ALARM_FRAMES,
               f"{total} frames")
        expect(f"genuine false alarms, {segments} segments", alarms == 0, rate(alarms, total))
        totals.append((segments, alarms, total))

    far = sum(1 for v in genuine if abs(v[4]) > ARRIVAL_BOUND or abs(v[3]) > ARRIVAL_BOUND)
    expect("genuine arrivals within one sample of the truth", far == 0, f"{far} frames")

    # genuine STS 6 dB below the target, reported only
    for segments in SEGMENTS:
        for prf in (0, 1):
            for echoes in (False, True):
                generator = generator_of(f"low-{prf_name(prf)}-{segments}-{echoes}")
                verdicts = run_case(generator, prf, segments, LOW_FRAMES, LOW_PNR_DB, echoes,
                                    STS_MARGIN_MIN)
                rows.append(summary("genuine", prf, segments, f"{LOW_PNR_DB:.0f} dB",
                                    "echoes" if echoes else "LOS", STS_MARGIN_MIN, verdicts))

    # forged STS at the target PNR and without noise, at the reset margin
    for segments in SEGMENTS:
        for prf in (0, 1):
            for pnr_db in FORGED_PNR_DB:
                generator = generator_of(f"forged-{prf_name(prf)}-{segments}-{pnr_db}")
                verdicts = run_case(generator, prf, segments, FORGED_FRAMES, pnr_db, True,
                                    STS_MARGIN, forged=True)
                passed = sum(1 for v in verdicts if v[0])
                condition = "no noise" if pnr_db is None else f"{pnr_db:.0f} dB"
                rows.append(summary("forged", prf, segments, condition, "echoes", STS_MARGIN,
                                    verdicts))
                expect(f"forged STS_VALID, {prf_name(prf)} MHz, {segments} segments, {condition}",
                       passed <= FORGED_PASS_MAX * len(verdicts), rate(passed, len(verdicts)))

    # genuine STS shifted against the preamble, at the reset margin
    for segments in SEGMENTS:
        for prf in (0, 1):
            for shift in SHIFTS:
                generator = generator_of(f"shifted-{prf_name(prf)}-{segments}-{shift}")
                verdicts = run_case(generator, prf, segments, SHIFTED_FRAMES, TARGET_PNR_DB,
                                    False, STS_MARGIN, shift=shift)
                passed = sum(1 for v in verdicts if v[0])
                rows.append(summary(f"shifted {shift:+d}", prf, segments,
                                    f"{TARGET_PNR_DB:.0f} dB", "LOS", STS_MARGIN, verdicts))
                expect(f"shifted {shift:+d} STS_VALID, {prf_name(prf)} MHz, {segments} segments",
                       passed == 0, rate(passed, len(verdicts)))

    print(f"{'STS':11s} {'PRF':>6s} {'segs':>4s} {'PNR':>9s} {'channel':8s} {'margin':>6s} "
          f"{'frames':>6s} {'untrusted':>9s} {'beyond':>6s} {'valid':>5s} {'abs(D)':>6s} "
          f"{'RX RMS':>7s} {'STS RMS':>7s}")
    for (kind, prf, segments, condition, channel, margin, frames, untrusted, beyond, valid, worst,
         rx_rms, sts_rms) in rows:
        print(f"{kind:11s} {prf_name(prf):>6s} {segments:4d} {condition:>9s} {channel:8s} "
              f"{margin:6d} {frames:6d} {untrusted:9d} {beyond:6d} {valid:5d} "
              f"{'-' if worst is None else worst:>6} {rx_rms:7.1f} {sts_rms:7.1f}")
    for segments, alarms, total in totals:
        worst = max(row[10] or 0 for row in rows
                    if row[0] == "genuine" and row[2] == segments and row[3].startswith("30"))
        print(f"genuine at the target, {segments} segments: STS_VALID clear in {alarms} of {total} "
              f"frames at MARGIN {STS_MARGIN_MIN}, worst abs(D) {worst} (limit "
              f"{seq.MARGIN_STEP * STS_MARGIN_MIN})")
    print("mean arrival error of the genuine frames at the target per offset, RX and STS:")
    for ppm in OFFSETS_PPM:
        chosen = [v for v in genuine if v[5] == ppm]
        rx_bias = INDEX_PS * np.mean([v[3] for v in chosen])
        sts_bias = INDEX_PS * np.mean([v[4] for v in chosen])
        print(f"  {ppm:+3d} ppm, {len(chosen):4d} frames: RX {rx_bias:+6.2f} ps, "
              f"STS {sts_bias:+6.2f} ps")
    print(f"CPU {time.process_time() - started:.1f} s")

    for line in failures:
        print("FAIL " + line)
    print("test_sts_trust: " + ("PASS" if not failures else f"{len(failures)} failures"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
