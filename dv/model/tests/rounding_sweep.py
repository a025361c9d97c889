#!/usr/bin/env python3
# ============================================================================
# rounding_sweep.py : noise-free RX_TS offset sweep at N = 508
# ============================================================================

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

# Four frames per point, the true arrival stepping by a quarter of a time unit
DITHER = 4

# Bound of the bench sweeps: the mean error of a point within 5 ps of its value at 0 ppm
BOUND_PS = 5.0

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
    """Mean RX_TS error in ps over the dithered frames of one point: rounded once, not rounded,
    and with the fraction and the drift term rounded apart."""
    truth_rmarker = float(frame.truth(np.array([frame.rmarker]))[0])
    single = []
    exact = []
    twice = []
    for step in range(DITHER):
        position = PEAK_TAP + fraction + step / (DITHER * 128.0)
        values = frame.cir(position, GAIN, TAPS)
        taps = ([int(round(v.real)) for v in values], [int(round(v.imag)) for v in values])
        result = fp.first_path([taps, taps], 0, PEAK_TAP, 48, 64, frame.reports["res_span"])
        truth = 128 * (position - PEAK_TAP + truth_rmarker)
        offset = seq.arrival_offset(result["fp_index"], frame.drift_rx, PEAK_TAP)
        single.append(seq.round_to_unit(offset) - truth)
        drift = frame.sets.exact_rx(frame.ppm_fit, frame.rmarker)
        exact.append((result["fp_index"] + drift) / 8.0 - 128 * PEAK_TAP - truth)
        twice.append(separate(result, frame.drift_rx) - truth)
    return [float(np.mean(values)) * UNIT_PS for values in (single, exact, twice)]


rows = []
for weight in LAST_WEIGHTS:
    frames = {ppm: ranging.TimingFrame(ppm, SYMBOLS, weight, SYMBOL) for ppm in OFFSETS_PPM}
    for fraction in FRACTIONS:
        errors = {ppm: point_errors(frames[ppm], fraction) for ppm in OFFSETS_PPM}
        for ppm in OFFSETS_PPM:
            single, exact, twice = (value - zero for value, zero in zip(errors[ppm], errors[0]))
            rows.append((weight, fraction, ppm, len(frames[ppm].slips), errors[ppm][0], single,
                         exact, twice))
            expect(f"mean RX_TS error at {ppm:+d} ppm, fraction {fraction}, last element {weight}",
                   abs(single) <= BOUND_PS, f"{single:+.2f} ps from its value at 0 ppm")

# Mean errors in ps: of the point, and of each form less its value at 0 ppm
print(f"{'last':>4s} {'fraction':>8s} {'ppm':>4s} {'slips':>5s} {'error':>8s} {'moved':>8s} "
      f"{'unrounded':>9s} {'separate':>8s}")
for weight, fraction, ppm, slips, error, single, exact, twice in rows:
    print(f"{weight:4d} {fraction:8.1f} {ppm:+4d} {slips:5d} {error:+8.2f} {single:+8.2f} "
          f"{exact:+9.2f} {twice:+8.2f}")
worst = [max(abs(row[column]) for row in rows) for column in (5, 6, 7)]
past = sum(1 for row in rows if abs(row[5]) > BOUND_PS)
print(f"rounding_sweep: the mean RX_TS error moves at most {worst[0]:.2f} ps from 0 ppm with the "
      f"single rounding, {past} of {len(rows)} points past {BOUND_PS:.0f} ps, {worst[1]:.2f} ps "
      f"unrounded and {worst[2]:.2f} ps with the fraction and the drift term rounded apart")
for line in failures:
    print(f"FAIL {line}")
print(f"rounding_sweep: {len(failures)} failures")
sys.exit(1 if failures else 0)
