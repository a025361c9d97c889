#!/usr/bin/env python3
# ============================================================================
# rounding_sweep.py : noise-free RX_TS offset sweep at N = 508
# ============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import fp, ranging, seq  # noqa: E402

UNIT_PS = 1e12 / (128 * 499.2e6)
SYMBOL = 508
SYMBOLS = 48
PEAK_TAP = 48
TAPS = 64
GAIN = 16.0 * 126 * SYMBOLS
OFFSETS_PPM = (-40, -30, -20, -10, 0, 10, 20, 30, 40)
FRACTIONS = (0.1, 0.4, 0.7)

# The preamble-end symbol is an SFD element -1 or 0 (the two tables of the bench sweeps)
LAST_WEIGHTS = (-1, 0)

# Bound of the bench sweeps: the mean error of a point within 5 ps of its value at 0 ppm
BOUND_PS = 5.0

parser = argparse.ArgumentParser()
parser.add_argument("--frames", type=int, default=4,
                    help="frames per time unit, the true arrival stepping by 1/frames unit")
parser.add_argument("--units", type=int, default=1,
                    help="time units that the frames of a point cover")
arguments = parser.parse_args()
FRAMES = arguments.frames
UNITS = arguments.units

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def separate(result, drift):
    """The arrival offset with the fraction and the drift term each rounded to the time unit."""
    lobe_tap = PEAK_TAP - fp.WINDOW_PRE + result["lobe"]
    fraction = min((result["combined_fraction"] + result["referral"] + 4) >> 3, 63)
    term = -((-drift + 4) >> 3) if drift < 0 else (drift + 4) >> 3
    return 128 * (lobe_tap - PEAK_TAP) + fraction + term


def point_errors(frame, fraction):
    """Mean RX_TS error in time units over the frames of one point, in four forms.

    The forms are the sequencer sum rounded once, the same sum before its rounding, the sum
    with the drift term before its floor, and the fraction and the drift term rounded apart.
    """
    truth_rmarker = float(frame.truth(np.array([frame.rmarker]))[0])
    drift_exact = frame.sets.exact_rx(frame.ppm_fit, frame.rmarker)
    errors = [[], [], [], []]
    for step in range(FRAMES * UNITS):
        position = PEAK_TAP + fraction + step / (FRAMES * 128.0)
        values = frame.cir(position, GAIN, TAPS)
        taps = ([int(round(v.real)) for v in values], [int(round(v.imag)) for v in values])
        result = fp.first_path([taps, taps], 0, PEAK_TAP, 48, 64, frame.reports["res_span"])
        truth = 128 * (position - PEAK_TAP + truth_rmarker)
        offset = seq.arrival_offset(result["fp_index"], frame.drift_rx, PEAK_TAP)
        errors[0].append(seq.round_to_unit(offset) - truth)
        errors[1].append(offset / 8.0 - truth)
        errors[2].append((result["fp_index"] + drift_exact) / 8.0 - 128 * PEAK_TAP - truth)
        errors[3].append(separate(result, frame.drift_rx) - truth)
    return [float(np.mean(values)) for values in errors]


# ----------------------------------------------------------------------------
# Sweep
# ----------------------------------------------------------------------------

rows = []
rounding_moves = []
for weight in LAST_WEIGHTS:
    frames = {ppm: ranging.TimingFrame(ppm, SYMBOLS, weight, SYMBOL) for ppm in OFFSETS_PPM}
    for fraction in FRACTIONS:
        errors = {ppm: point_errors(frames[ppm], fraction) for ppm in OFFSETS_PPM}
        for ppm in OFFSETS_PPM:
            moved = [UNIT_PS * (value - zero) for value, zero in zip(errors[ppm], errors[0])]
            rounding = UNIT_PS * (errors[ppm][0] - errors[ppm][1])
            rounding_moves.append(rounding - UNIT_PS * (errors[0][0] - errors[0][1]))
            rows.append((weight, fraction, ppm, len(frames[ppm].slips),
                         frames[ppm].reports["res_span"], UNIT_PS * errors[ppm][0], *moved,
                         rounding))
            expect(f"mean RX_TS error at {ppm:+d} ppm, fraction {fraction}, last element {weight}",
                   abs(moved[0]) <= BOUND_PS, f"{moved[0]:+.2f} ps from its value at 0 ppm")

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

# Mean errors in ps: of the point, of each form less its value at 0 ppm, and of the rounding
print(f"{FRAMES * UNITS} frames per point, steps of 1/{FRAMES} time unit over "
      f"{UNITS} unit{'s' if UNITS > 1 else ''}")
print(f"{'last':>4s} {'fraction':>8s} {'ppm':>4s} {'slips':>5s} {'span':>4s} {'error':>7s} "
      f"{'moved':>7s} {'sum':>7s} {'exact':>7s} {'separate':>8s} {'rounding':>8s}")
for weight, fraction, ppm, slips, span, error, single, total, exact, twice, rounding in rows:
    print(f"{weight:4d} {fraction:8.1f} {ppm:+4d} {slips:5d} {span:4d} {error:+7.2f} "
          f"{single:+7.2f} {total:+7.2f} {exact:+7.2f} {twice:+8.2f} {rounding:+8.2f}")
worst = [max(abs(row[column]) for row in rows) for column in (6, 7, 8, 9, 10)]
past = sum(1 for row in rows if abs(row[6]) > BOUND_PS)
print(f"rounding_sweep: the mean RX_TS error moves at most {worst[0]:.2f} ps from 0 ppm with the "
      f"single rounding, {past} of {len(rows)} points past {BOUND_PS:.0f} ps, {worst[1]:.2f} ps "
      f"before the rounding, {worst[2]:.2f} ps with the drift term before its floor and "
      f"{worst[3]:.2f} ps with the fraction and the drift term rounded apart")
print(f"rounding_sweep: the rounding to the time unit moves a point's mean by at most "
      f"{worst[4]:.2f} ps, and by at most {max(abs(value) for value in rounding_moves):.2f} ps "
      f"against the shift at 0 ppm")
for line in failures:
    print(f"FAIL {line}")
print(f"rounding_sweep: {len(failures)} failures")
sys.exit(1 if failures else 0)
