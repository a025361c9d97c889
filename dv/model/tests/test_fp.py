#!/usr/bin/env python3
# ============================================================================
# test_fp.py : two-chain first-path model against the pulse it assumes
# ============================================================================

import cmath
import math
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import fp, pulse  # noqa: E402

UNIT_PS = 1e12 / (128 * 499.2e6)
SYMBOL = 64
PEAK_TAP = 48
PNR_DB = 30.0
NOISY_FRAMES = 3000
CARRIER_FRAMES = 1000
ANGLE_MAX_DEG = 60.0
SPAN_MAX = 160

# Carriers in sample rates with the CFO_CFG.SCALE that programs them: channels 5, 9 and 3
CARRIERS = ((13, 19231), (16, 15625), (9, 27778))
REFERENCE_CARRIER = 13

# Paired frames differ between carriers only in the referral, whose noise is
# a few hundredths of a picosecond, so 0.5 ps covers every carrier.
CARRIER_RMS_TOLERANCE_PS = 0.5

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


# ----------------------------------------------------------------------------
# Fraction table and its interpolation
# ----------------------------------------------------------------------------
table = fp.fraction_table()
expect("table span points", len(table) == fp.TABLE_SPANS, f"{len(table)}")
for point, row in enumerate(table):
    expect(f"table point {point} ends", row[0] == 0 and row[32] == 512, f"{row[0]} {row[32]}")
    expect(f"table point {point} rises", all(b > a for a, b in zip(row, row[1:])), str(row))

generator = random.Random("fp-table")
for _ in range(2000):
    q = generator.randrange(1025)
    span = generator.randrange(256)
    point, rest = span // 16, span % 16
    j, r = q // 32, q % 32
    low = [table[point][j], table[point][min(j + 1, 32)]]
    high = [table[point + 1][j], table[point + 1][min(j + 1, 32)]]
    exact = ((16 - rest) * ((32 - r) * low[0] + r * low[1])
             + rest * ((32 - r) * high[0] + r * high[1])) / 512.0
    _, u = fp.table_fraction(q, 1024, span)
    expect(f"fraction at q {q}, span {span}", u == math.floor(exact + 0.5),
           f"{u} against {exact:.3f}")
_, u = fp.table_fraction(3, 2, 200)
expect("ratio limited to one", u == 512, f"{u}")
_, u = fp.table_fraction(5, 0, 40)
expect("zero denominator", u == 512, f"{u}")
expect("fraction follows the span",
       all(fp.table_fraction(300, 1024, s)[1] >= fp.table_fraction(300, 1024, s + 1)[1]
           for s in range(255)), "a wider span gave a larger fraction")

# ----------------------------------------------------------------------------
# Carrier factor from SCALE
# ----------------------------------------------------------------------------
for scale, factor in ((0, 5041), (19231, 5041), (15625, 4096), (27778, 7282), (65535, 17180),
                      (1, 0), (4, 1)):
    expect(f"carrier factor of SCALE {scale}", fp.carrier_factor(scale) == factor,
           f"{fp.carrier_factor(scale)}")
for carrier, scale in CARRIERS:
    expect(f"factor of C = {carrier}",
           abs(fp.carrier_factor(scale) - 2 ** 16 / carrier) <= 0.5, f"{fp.carrier_factor(scale)}")


# ----------------------------------------------------------------------------
# Channel of one path at both antennas
# ----------------------------------------------------------------------------
def smeared_taps(position, width, symbol=SYMBOL):
    taps = np.arange(symbol)
    offsets = (np.arange(64) + 0.5) / 64 * width - width / 2
    return np.mean(pulse.pulse(taps[:, None] - position - offsets[None, :]), axis=1)


def antenna_cirs(position, angle, phase, gain, width, carrier, noise=None):
    """Complex CIRs of both chains, antenna 1 later by the delay the angle gives.

    The antennas are half a wavelength apart at the carrier.
    """
    delay = math.sin(angle) / (2 * carrier)
    cirs = []
    for antenna in range(2):
        turn = phase - 2 * math.pi * carrier * delay * antenna
        values = gain * cmath.exp(1j * turn) * smeared_taps(position + antenna * delay, width)
        if noise is not None:
            values = values + noise[antenna]
        cirs.append(values)
    return cirs, delay


def integer_taps(values):
    return ([int(round(v.real)) for v in values], [int(round(v.imag)) for v in values])


def unit_index(result):
    """First path in 1/128 sample from the wide index."""
    return result["fp_index"] / 8.0


# ----------------------------------------------------------------------------
# Noise-free path: position at antenna 0, PDoA, referral sign
# ----------------------------------------------------------------------------
noise_free = {}
for carrier, scale in CARRIERS:
    generator = random.Random(f"fp-noise-free-{carrier}")
    worst = {"index": 0.0, "unreferred": 0.0, "pdoa": 0.0, "float": 0.0}
    for trial in range(80):
        span = generator.randrange(SPAN_MAX + 1)
        position = PEAK_TAP + generator.uniform(-0.5, 0.5)
        angle = math.radians(generator.uniform(-ANGLE_MAX_DEG, ANGLE_MAX_DEG))
        phase = generator.uniform(-math.pi, math.pi)
        gain = 2 ** generator.uniform(14, 22)
        values, delay = antenna_cirs(position, angle, phase, gain, span / 128.0, carrier)
        cirs = [integer_taps(v) for v in values]
        result = fp.first_path(cirs, 0, PEAK_TAP, 0x40, 0x40, span, scale)
        truth_pdoa = -carrier * delay
        pdoa_error = abs((result["pdoa"] - 65536 * truth_pdoa + 32768) % 65536 - 32768)
        unreferred = (128 * (PEAK_TAP - fp.WINDOW_PRE + result["lobe"])
                      + result["combined_fraction"] / 8)
        worst["index"] = max(worst["index"], abs(unit_index(result) - 128 * position))
        worst["unreferred"] = max(worst["unreferred"], abs(unreferred - 128 * position))
        worst["pdoa"] = max(worst["pdoa"], pdoa_error)

        # the referral moves the estimate towards antenna 0, against the sign of the delay
        if abs(delay) > 0.01:
            expect(f"referral sign at C = {carrier}",
                   (result["referral"] < 0) == (delay > 0) and result["referral"] != 0,
                   f"R {result['referral']} for antenna 1 later by {delay:+.4f} sample")
        estimate, _ = fp.refine_float(cirs, result["lobe"] + PEAK_TAP - fp.WINDOW_PRE, span,
                                      carrier=carrier)
        worst["float"] = max(worst["float"], abs(estimate - position) * 128)
    noise_free[carrier] = worst
    expect(f"bit-exact first path at antenna 0 of a smeared path, C = {carrier}",
           worst["index"] <= 2.0, f"worst {worst['index']:.2f} units")
    expect(f"PDoA of a smeared path against -C D, C = {carrier}", worst["pdoa"] <= 16,
           f"worst {worst['pdoa']:.1f} LSB")
    expect(f"float first path at antenna 0 of a smeared path, C = {carrier}",
           worst["float"] <= 0.5, f"worst {worst['float']:.3f} units")
    expect(f"referral needed at the angles drawn, C = {carrier}",
           worst["unreferred"] > 4 * worst["index"],
           f"unreferred estimate within {worst['unreferred']:.2f} units of antenna 0")

# ----------------------------------------------------------------------------
# STS first path of both chains, noise-free, at the offset and angle drawn
# ----------------------------------------------------------------------------
# STS tap j is preamble tap PEAK_TAP + OFFSET + j, and the STS search refers
# its combined fraction to antenna 0 with the same carrier factor.
STS_OFFSET = -16
for carrier, scale in CARRIERS:
    generator = random.Random(f"fp-sts-{carrier}")
    worst_sts = 0.0
    for trial in range(40):
        span = generator.randrange(SPAN_MAX + 1)
        position = PEAK_TAP + generator.uniform(-0.5, 3.5)
        angle = math.radians(generator.uniform(-ANGLE_MAX_DEG, ANGLE_MAX_DEG))
        values, delay = antenna_cirs(position - PEAK_TAP - STS_OFFSET, angle,
                                     generator.uniform(-math.pi, math.pi), 2 ** 20,
                                     span / 128.0, carrier)
        cirs = [integer_taps(v) for v in values]
        search = fp.sts_first_path(cirs, PEAK_TAP, STS_OFFSET, 0x30, 0x40, span, scale)
        worst_sts = max(worst_sts, abs(search["fp_sts_index"] / 8.0 - 128 * position))
        if abs(delay) > 0.01:
            expect(f"STS referral sign at C = {carrier}",
                   (search["referral"] < 0) == (delay > 0), f"R {search['referral']}")
        trusted, _ = fp.sts_trusted(search, 160)
        expect(f"noise-free STS trusted at C = {carrier}", trusted, str(search["peak"]))
    noise_free[carrier]["sts"] = worst_sts
    expect(f"bit-exact STS first path at antenna 0, C = {carrier}", worst_sts <= 2.0,
           f"worst {worst_sts:.2f} units")

# ----------------------------------------------------------------------------
# No edge: the combined peak slot without refinement
# ----------------------------------------------------------------------------
flat = ([0] * SYMBOL, [0] * SYMBOL)
flat[0][PEAK_TAP] = 1000
result = fp.first_path([flat, flat], 0, PEAK_TAP, 0x40, 0xFF, 0)
expect("single tap above the peak fraction", result["fp_index"] == 1024 * PEAK_TAP,
       f"{result['fp_index']}")
empty = ([0] * SYMBOL, [0] * SYMBOL)
result = fp.first_path([empty, empty], 1, PEAK_TAP, 0x40, 0x40, 0)
expect("window of zeros", result["fp_index"] == 1024 * (PEAK_TAP - fp.WINDOW_PRE)
       and result["pdoa"] == 0, f"{result['fp_index']} {result['pdoa']}")

# an STS without an edge gives the combined peak tap, and indices are limited at zero
quiet = ([0] * fp.STS_TAPS, [0] * fp.STS_TAPS)
quiet[0][5] = 1000
search = fp.sts_first_path([quiet, quiet], PEAK_TAP, STS_OFFSET, 0x30, 0x40, 0)
expect("STS peak before the window", search["edge"] is None
       and search["fp_sts_index"] == 1024 * (PEAK_TAP + STS_OFFSET + 5),
       f"{search['fp_sts_index']}")
expect("STS without an edge is untrusted", not fp.sts_trusted(search, 160)[0], "trusted")
search = fp.sts_first_path([quiet, quiet], 8, STS_OFFSET, 0x30, 0x40, 0)
expect("STS index limited at zero", search["fp_sts_index"] == 0, f"{search['fp_sts_index']}")
# a path on tap 0 whose chain 1 lags by a quarter turn refers to before tap 0
early = [([1000] + [0] * (SYMBOL - 1), [0] * SYMBOL), ([0] * SYMBOL, [-1000] + [0] * (SYMBOL - 1))]
result = fp.first_path(early, 0, fp.WINDOW_PRE, 0x40, 0x40, 0)
expect("preamble index limited at zero", (result["pdoa"], result["referral"], result["fp_index"])
       == (-16384, -10, 0), f"{result['pdoa']} {result['referral']} {result['fp_index']}")
expect("index limit", fp.limit_index(1 << 19) == (1 << 19) - 1 and fp.limit_index(-5) == 0,
       f"{fp.limit_index(1 << 19)}")

# ----------------------------------------------------------------------------
# Noisy frames at 30 dB accumulated-CIR PNR on every carrier
# ----------------------------------------------------------------------------
# PNR is the peak over the complex noise RMS of one chain. Paths lie at a
# random fraction, carrier phase and angle within 60 degrees, smeared over a
# random span. The other carriers see the first draws of the reference
# carrier, so their figures differ from its figure on those frames only by
# the referral.
draws = np.random.default_rng(0x30DB)
gain = 2.0 ** 18
sigma = gain / (10 ** (PNR_DB / 20) * math.sqrt(2))
frames = []
for frame in range(NOISY_FRAMES):
    span = int(draws.integers(SPAN_MAX + 1))
    frames.append({"span": span, "position": PEAK_TAP + draws.uniform(-0.5, 0.5),
                   "angle": math.radians(draws.uniform(-ANGLE_MAX_DEG, ANGLE_MAX_DEG)),
                   "phase": draws.uniform(-math.pi, math.pi),
                   "noise": sigma * (draws.standard_normal((2, SYMBOL))
                                     + 1j * draws.standard_normal((2, SYMBOL)))})

figures = {}
start = PEAK_TAP - fp.WINDOW_PRE
for carrier, scale in CARRIERS:
    errors = {"one chain": [], "two chains": [], "two chains, unreferred": [], "bit-exact": []}
    float_gap = []
    past_peak = 0
    past_lobe = 0
    unrefined = 0
    count = NOISY_FRAMES if carrier == REFERENCE_CARRIER else CARRIER_FRAMES
    for frame in frames[:count]:
        values, _ = antenna_cirs(frame["position"], frame["angle"], frame["phase"], gain,
                                 frame["span"] / 128.0, carrier, frame["noise"])
        cirs = [integer_taps(v) for v in values]
        result = fp.first_path(cirs, 0, PEAK_TAP, 0x40, 0x40, frame["span"], scale)
        past_peak += result["fp_index"] // 1024 > start + result["peak_slot"]
        if result["lobe"] is None:
            unrefined += 1
            continue
        past_lobe += result["fp_index"] // 1024 > start + result["lobe"]
        position = frame["position"]
        ratios, fractions = fp.ratio_grid(frame["span"])
        two_tap = start + result["lobe"]
        terms = fp.float_terms(cirs, two_tap)
        phi = float(np.interp(fp.float_ratio(*terms[:2]), ratios, fractions))
        two, _ = fp.float_position(cirs, two_tap, terms, phi, carrier=carrier)
        unreferred, _ = fp.float_position(cirs, two_tap, terms, phi, refer=False)
        errors["two chains"].append(two - position)
        errors["two chains, unreferred"].append(unreferred - position)
        errors["bit-exact"].append(result["fp_index"] / 1024 - position)
        float_gap.append(abs(unit_index(result) - 128 * two))

        # chain 0 alone chooses its own lobe tap from its own magnitudes
        if carrier == REFERENCE_CARRIER:
            alone = fp.first_path([cirs[0], cirs[0]], 0, PEAK_TAP, 0x40, 0x40, frame["span"])
            one_tap = start + alone["lobe"]
            terms = fp.float_terms(cirs, one_tap, (0,))
            phi = float(np.interp(fp.float_ratio(*terms[:2]), ratios, fractions))
            one, _ = fp.float_position(cirs, one_tap, terms, phi, refer=False)
            errors["one chain"].append(one - position)

    figures[carrier] = {name: math.sqrt(np.mean(np.square(values))) * 128 * UNIT_PS
                        for name, values in errors.items() if values}
    figures[carrier]["frames"] = count
    paired = errors["bit-exact"][:CARRIER_FRAMES]
    figures[carrier]["paired"] = math.sqrt(np.mean(np.square(paired))) * 128 * UNIT_PS
    figures[carrier]["within"] = float(np.mean(np.array(float_gap) <= 2))
    expect(f"first path never past the combined peak slot, C = {carrier}", past_peak == 0,
           f"{past_peak} frames")
    expect(f"first path never past the lobe slot, C = {carrier}", past_lobe == 0,
           f"{past_lobe} frames")
    expect(f"every noisy frame refined, C = {carrier}", unrefined == 0,
           f"{unrefined} frames without an edge")
    expect(f"bit-exact within 2 LSB of the float model, C = {carrier}",
           figures[carrier]["within"] >= 0.99, f"{100 * figures[carrier]['within']:.1f} %")

reference = figures[REFERENCE_CARRIER]
gain_db = 20 * math.log10(reference["one chain"] / reference["two chains"])
expect("two chains against one at 30 dB", gain_db >= 2.0, f"{gain_db:.2f} dB")
for carrier, _ in CARRIERS:
    expect(f"referred first path at C = {carrier} as on C = {REFERENCE_CARRIER}",
           figures[carrier]["paired"] <= reference["paired"] + CARRIER_RMS_TOLERANCE_PS,
           f"{figures[carrier]['paired']:.2f} ps against {reference['paired']:.2f} ps")

for line in failures:
    print(f"FAIL {line}")
for carrier, scale in CARRIERS:
    worst = noise_free[carrier]
    print(f"test_fp: C = {carrier} (SCALE {scale}), noise-free worst first path "
          f"{worst['index']:.2f} units, PDoA {worst['pdoa']:.1f} LSB, float "
          f"{worst['float']:.3f} units, unreferred {worst['unreferred']:.2f} units, STS first "
          f"path {worst['sts']:.2f} units")
    print(f"test_fp: C = {carrier}, {figures[carrier]['frames']} frames at {PNR_DB:.0f} dB PNR "
          f"within +-{ANGLE_MAX_DEG:.0f} deg, RMS error at antenna 0: "
          + ", ".join(f"{name} {value:.1f} ps" for name, value in figures[carrier].items()
                      if name not in ("within", "frames", "paired"))
          + f", bit-exact over the first {CARRIER_FRAMES} frames "
          f"{figures[carrier]['paired']:.2f} ps"
          + f", bit-exact within 2 LSB of float in {100 * figures[carrier]['within']:.1f} %")
print(f"test_fp: two chains gain {gain_db:.2f} dB over one at C = {REFERENCE_CARRIER}")
print(f"test_fp: {len(failures)} failures")
sys.exit(1 if failures else 0)
