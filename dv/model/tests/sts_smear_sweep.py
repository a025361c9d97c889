#!/usr/bin/env python3
# ============================================================================
# sts_smear_sweep.py : noise-free STS_TS offset sweep
# ============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import fp, ranging, seq  # noqa: E402

UNIT_PS = 1e12 / (128 * 499.2e6)
SYMBOLS = 64
PEAK_TAP = 48
STS_OFFSET = -24
STS_TAPS = 64
GAIN = 64000.0
MODES = (508, 124)
SEGMENTS = (1, 2, 4)
OFFSETS_PPM = (-40, -30, -20, -10, 0, 10, 20, 30, 40)
FRACTIONS = (0.1, 0.4, 0.7)

# Eight frames per fraction, the true arrival stepping by 1/8 time unit
FRAMES = 8

# Bound of the preamble sweeps: the mean error of a point within 5 ps of its value at 0 ppm
BOUND_PS = 5.0

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def slip_sides(frame):
    """Slips that reach the STS cycles, and the share of those cycles on the smallest side."""
    sides = np.array([frame.sets.slips_delayed(cycle) for cycle in frame.sts])
    counts = np.unique(sides, return_counts=True)[1]
    return len(counts) - 1, float(counts.min() / len(frame.sts)) if len(counts) > 1 else 0.0


def point_error(frame):
    """Mean STS arrival error in time units, the sequencer sum before its rounding."""
    truth_rmarker = float(frame.truth(np.array([frame.rmarker]))[0])
    weights = [1] * len(frame.sts)
    errors = []
    for fraction in FRACTIONS:
        for step in range(FRAMES):
            position = PEAK_TAP + fraction + step / (FRAMES * 128.0)
            values = frame.cir(position - PEAK_TAP - STS_OFFSET, GAIN, STS_TAPS, frame.sts,
                               weights)
            taps = ([int(round(v.real)) for v in values], [int(round(v.imag)) for v in values])
            result = fp.sts_first_path([taps, taps], PEAK_TAP, STS_OFFSET, 0x30, 0x40,
                                       frame.reports["span_sts"])
            offset = seq.arrival_offset(result["fp_sts_index"], frame.drift_sts, PEAK_TAP)
            errors.append(offset / 8.0 - 128 * (position - PEAK_TAP + truth_rmarker))
    return float(np.mean(errors))


# ----------------------------------------------------------------------------
# Sweep
# ----------------------------------------------------------------------------

rows = []
for symbol in MODES:
    for segments in SEGMENTS:
        frames = {ppm: ranging.TimingFrame(ppm, SYMBOLS, -1, symbol, segments=segments)
                  for ppm in OFFSETS_PPM}
        errors = {ppm: point_error(frames[ppm]) for ppm in OFFSETS_PPM}
        for ppm in OFFSETS_PPM:
            frame = frames[ppm]
            moved = UNIT_PS * (errors[ppm] - errors[0])
            rows.append((symbol, segments, ppm, *slip_sides(frame),
                         frame.reports["span_sts"], UNIT_PS * errors[ppm], moved))
            expect(f"mean STS_TS error at N = {symbol}, G = {segments}, {ppm:+d} ppm",
                   abs(moved) <= BOUND_PS, f"{moved:+.2f} ps from its value at 0 ppm")

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

# Slips inside the STS, share of the STS cycles on the smaller side, width, mean errors in ps
print(f"{'N':>4s} {'segs':>4s} {'ppm':>4s} {'slips':>5s} {'share':>5s} {'width':>5s} "
      f"{'error':>7s} {'moved':>7s}")
for symbol, segments, ppm, inside, share, width, error, moved in rows:
    print(f"{symbol:4d} {segments:4d} {ppm:+4d} {inside:5d} {share:5.2f} {width:5d} "
          f"{error:+7.2f} {moved:+7.2f}")
worst = max(rows, key=lambda row: abs(row[7]))
print(f"sts_smear_sweep: the mean STS_TS error moves at most {abs(worst[7]):.2f} ps from 0 ppm "
      f"(N = {worst[0]}, G = {worst[1]}, {worst[2]:+d} ppm), "
      f"{sum(1 for row in rows if abs(row[7]) > BOUND_PS)} of {len(rows)} points past "
      f"{BOUND_PS:.0f} ps")
for line in failures:
    print(f"FAIL {line}")
print(f"sts_smear_sweep: {len(failures)} failures")
sys.exit(1 if failures else 0)
