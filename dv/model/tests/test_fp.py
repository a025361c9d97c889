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

from nvu_model import channel, fp, pulse  # noqa: E402

UNIT_PS = 1e12 / (128 * 499.2e6)
SYMBOL = 64
PEAK_TAP = 48
PNR_DB = 30.0
NOISY_FRAMES = 3000
ANGLE_MAX_DEG = 60.0

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


# ----------------------------------------------------------------------------
# Fraction table
# ----------------------------------------------------------------------------
table = fp.fraction_table()
for span_bin, row in enumerate(table):
    expect(f"table bin {span_bin} ends", row[0] == 0 and row[32] == 512, f"{row[0]} {row[32]}")
    expect(f"table bin {span_bin} rises", all(b > a for a, b in zip(row, row[1:])), str(row))


# ----------------------------------------------------------------------------
# Channel of one path at both antennas
# ----------------------------------------------------------------------------
def smeared_taps(position, width, symbol=SYMBOL):
    taps = np.arange(symbol)
    offsets = (np.arange(64) + 0.5) / 64 * width - width / 2
    return np.mean(pulse.pulse(taps[:, None] - position - offsets[None, :]), axis=1)


def antenna_cirs(position, angle, phase, gain, width, sigma=0.0, generator=None):
    """Complex CIRs of both chains, antenna 1 later by the delay the angle gives."""
    delay = math.sin(angle) / (2 * channel.CARRIER_RATIO)
    cirs = []
    for antenna in range(2):
        turn = phase - 2 * math.pi * channel.CARRIER_RATIO * delay * antenna
        values = gain * cmath.exp(1j * turn) * smeared_taps(position + antenna * delay, width)
        if sigma:
            values = values + sigma * (generator.standard_normal(SYMBOL)
                                       + 1j * generator.standard_normal(SYMBOL))
        cirs.append(values)
    return cirs, delay


def integer_taps(values):
    return ([int(round(v.real)) for v in values], [int(round(v.imag)) for v in values])


# ----------------------------------------------------------------------------
# Noise-free path: position at antenna 0, PDoA, referral sign
# ----------------------------------------------------------------------------
generator = random.Random(0xF1F0)
worst_index = 0.0
worst_unreferred = 0.0
worst_pdoa = 0.0
worst_float = 0.0
for trial in range(80):
    span_bin = generator.randrange(fp.TABLE_BINS)
    width = fp.bin_width(span_bin)
    position = PEAK_TAP + generator.uniform(-0.5, 0.5)
    angle = math.radians(generator.uniform(-ANGLE_MAX_DEG, ANGLE_MAX_DEG))
    phase = generator.uniform(-math.pi, math.pi)
    gain = 2 ** generator.uniform(14, 22)
    values, delay = antenna_cirs(position, angle, phase, gain, width)
    cirs = [integer_taps(v) for v in values]
    result = fp.first_path(cirs, 0, PEAK_TAP, 0x40, 0x40, span_bin)
    truth_pdoa = -channel.CARRIER_RATIO * delay
    pdoa_error = abs((result["pdoa"] - 65536 * truth_pdoa + 32768) % 65536 - 32768)
    unreferred = 128 * (PEAK_TAP - fp.WINDOW_PRE + result["lobe"]) + result["combined_fraction"] / 8
    worst_index = max(worst_index, abs(result["fp_index"] - 128 * position))
    worst_unreferred = max(worst_unreferred, abs(unreferred - 128 * position))
    worst_pdoa = max(worst_pdoa, pdoa_error)

    # the referral moves the estimate towards antenna 0, against the sign of the delay
    if abs(delay) > 0.01:
        expect("referral sign", (result["referral"] < 0) == (delay > 0) and result["referral"] != 0,
               f"R {result['referral']} for antenna 1 later by {delay:+.4f} sample")
    estimate, _ = fp.refine_float(cirs, result["lobe"] + PEAK_TAP - fp.WINDOW_PRE,
                                  16 * span_bin + 8)
    worst_float = max(worst_float, abs(estimate - position) * 128)
expect("bit-exact first path at antenna 0 of a smeared path", worst_index <= 2.0,
       f"worst {worst_index:.2f} units")
expect("PDoA of a smeared path against -13 D", worst_pdoa <= 16, f"worst {worst_pdoa:.1f} LSB")
expect("float first path at antenna 0 of a smeared path", worst_float <= 0.5,
       f"worst {worst_float:.3f} units")
expect("referral needed at the angles drawn", worst_unreferred > 2.0,
       f"unreferred estimate within {worst_unreferred:.2f} units of antenna 0")

# ----------------------------------------------------------------------------
# No edge: the combined peak slot without refinement
# ----------------------------------------------------------------------------
flat = ([0] * SYMBOL, [0] * SYMBOL)
flat[0][PEAK_TAP] = 1000
result = fp.first_path([flat, flat], 0, PEAK_TAP, 0x40, 0xFF, 0)
expect("single tap above the peak fraction", result["fp_index"] == 128 * PEAK_TAP,
       f"{result['fp_index']}")
empty = ([0] * SYMBOL, [0] * SYMBOL)
result = fp.first_path([empty, empty], 1, PEAK_TAP, 0x40, 0x40, 0)
expect("window of zeros", result["fp_index"] == 128 * (PEAK_TAP - fp.WINDOW_PRE)
       and result["pdoa"] == 0, f"{result['fp_index']} {result['pdoa']}")

# ----------------------------------------------------------------------------
# Noisy frames at 30 dB accumulated-CIR PNR
# ----------------------------------------------------------------------------
# PNR is the peak over the complex noise RMS of one chain. Paths lie at a
# random fraction, carrier phase and angle within 60 degrees, smeared over a
# random span bin.
noise = np.random.default_rng(0x30DB)
gain = 2.0 ** 18
sigma = gain / (10 ** (PNR_DB / 20) * math.sqrt(2))
frames = []
past_peak = 0
past_lobe = 0
for frame in range(NOISY_FRAMES):
    span_bin = int(noise.integers(fp.TABLE_BINS))
    position = PEAK_TAP + noise.uniform(-0.5, 0.5)
    angle = math.radians(noise.uniform(-ANGLE_MAX_DEG, ANGLE_MAX_DEG))
    values, _ = antenna_cirs(position, angle, noise.uniform(-math.pi, math.pi), gain,
                             fp.bin_width(span_bin), sigma, noise)
    cirs = [integer_taps(v) for v in values]
    result = fp.first_path(cirs, 0, PEAK_TAP, 0x40, 0x40, span_bin)
    start = PEAK_TAP - fp.WINDOW_PRE
    past_peak += result["fp_index"] // 128 > start + result["peak_slot"]
    if result["lobe"] is None:
        continue
    past_lobe += result["fp_index"] // 128 > start + result["lobe"]

    # chain 0 alone chooses its own lobe tap from its own magnitudes
    alone = fp.first_path([cirs[0], cirs[0]], 0, PEAK_TAP, 0x40, 0x40, span_bin)
    frames.append({"bin": span_bin, "position": position, "cirs": cirs,
                   "index": result["fp_index"], "two": start + result["lobe"],
                   "one": start + alone["lobe"]})

# fractions inverted on each span bin's grid
for frame in frames:
    ratios, fractions = fp.ratio_grid(frame["bin"])
    for name, chains in (("two", (0, 1)), ("one", (0,))):
        terms = fp.float_terms(frame["cirs"], frame[name], chains)
        frame[f"terms_{name}"] = terms
        frame[f"phi_{name}"] = float(np.interp(fp.float_ratio(*terms[:2]), ratios, fractions))

errors = {"one chain": [], "two chains": [], "two chains, unreferred": [], "bit-exact": []}
float_gap = []
for frame in frames:
    cirs, position = frame["cirs"], frame["position"]
    two, _ = fp.float_position(cirs, frame["two"], frame["terms_two"], frame["phi_two"])
    unreferred, _ = fp.float_position(cirs, frame["two"], frame["terms_two"], frame["phi_two"],
                                      refer=False)
    one, _ = fp.float_position(cirs, frame["one"], frame["terms_one"], frame["phi_one"],
                               refer=False)
    errors["one chain"].append(one - position)
    errors["two chains"].append(two - position)
    errors["two chains, unreferred"].append(unreferred - position)
    errors["bit-exact"].append(frame["index"] / 128 - position)
    float_gap.append(abs(frame["index"] - 128 * two))

figures = {name: math.sqrt(np.mean(np.square(values))) * 128 * UNIT_PS
           for name, values in errors.items()}
within = float(np.mean(np.array(float_gap) <= 2))
gain_db = 20 * math.log10(figures["one chain"] / figures["two chains"])
expect("first path never past the combined peak slot", past_peak == 0, f"{past_peak} frames")
expect("first path never past the lobe slot", past_lobe == 0, f"{past_lobe} frames")
expect("every noisy frame refined", len(frames) == NOISY_FRAMES,
       f"{NOISY_FRAMES - len(frames)} frames without an edge")
expect("two chains against one at 30 dB", gain_db >= 2.0, f"{gain_db:.2f} dB")
expect("bit-exact within 2 LSB of the float model", within >= 0.99, f"{100 * within:.1f} %")

for line in failures:
    print(f"FAIL {line}")
print(f"test_fp: noise-free worst first path {worst_index:.2f} units, PDoA {worst_pdoa:.1f} LSB, "
      f"float {worst_float:.3f} units, unreferred {worst_unreferred:.2f} units")
print(f"test_fp: {NOISY_FRAMES} frames at {PNR_DB:.0f} dB PNR, RMS error at antenna 0: "
      + ", ".join(f"{name} {value:.1f} ps" for name, value in figures.items())
      + f", two chains gain {gain_db:.2f} dB, bit-exact within 2 LSB of float in "
      f"{100 * within:.1f} %")
print(f"test_fp: {len(failures)} failures")
sys.exit(1 if failures else 0)
