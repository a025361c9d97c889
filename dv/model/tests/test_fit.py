#!/usr/bin/env python3
# ============================================================================
# test_fit.py : least-squares offset, bit-exact against float, model figures
# ============================================================================

import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import cfo  # noqa: E402

FRAMES = 400
SYMBOL_SNR_DB = 12.0
TARGET_PPM = 0.1

# Pull-in requirement per mode: F within 1 ppm in every frame, CFO_PPM RMS within 0.25 ppm.
# The model misses both at N = 62, which cfo_pull_in.py checks as a known issue.
WORD_BOUND_PPM = 1.0
MODE_RMS_PPM = 0.25
MET_SYMBOLS = (124, 254, 508)

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def rms(values):
    return math.sqrt(sum(v * v for v in values) / len(values))


# ----------------------------------------------------------------------------
# Quotient against the float slope, two sources with their own intercepts
# ----------------------------------------------------------------------------
# Times in 16-cycle units, phases in 2^-16 turn, NCO word constant
words = cfo.Words(0, 0)
fit = cfo.Fit()
points = []
for index, (source, cycle, angle) in enumerate(
        [(0, 100, 10), (0, 164, 250), (0, 228, 480), (0, 292, 760), (1, 900, -3000),
         (1, 1028, -2500), (1, 1156, -1980), (1, 1284, -1490)]):
    fit.add(source, cycle, angle, words)
    points.append((source, (cycle - 100) >> 4, angle))
slope = cfo.fit_slope_float(points)
expected = int(abs(slope) * 512) * (1 if slope >= 0 else -1)
expect("quotient of a hand-built set", fit.quotient() == expected,
       f"{fit.quotient()} against {expected}")

# ----------------------------------------------------------------------------
# One intercept per source: a channel phase at the STS tap does not bend the slope
# ----------------------------------------------------------------------------
generator = random.Random("fit-sts-phase")
separate = []
pooled = []
for _ in range(100):
    points = [(0, 4.0 * k, generator.gauss(0.0, 0.02)) for k in range(48)]
    offset = generator.uniform(-0.5, 0.5)
    points += [(1, 400.0 + 16.0 * k, offset + generator.gauss(0.0, 0.02)) for k in range(32)]
    separate.append(cfo.fit_slope_float(points))
    pooled.append(cfo.fit_slope_float([(0, t, p) for _, t, p in points]))
expect("slope with an intercept per source", rms(separate) < 1e-4, f"{rms(separate):.2e}")
expect("one intercept is bent by the STS phase", rms(pooled) > 10 * rms(separate),
       f"{rms(pooled):.2e} against {rms(separate):.2e}")

# ----------------------------------------------------------------------------
# Figures per mode: 64 symbols, 12 dB per symbol, offsets uniform in +-40 ppm
# ----------------------------------------------------------------------------
# F at the SFD is the word after the fit load of the preamble finish, and the
# loop's F is taken at the last preamble block before it.
print(f"{'N':>4}  {'STS':>3}  {'fit RMS':>8}  {'fit p90':>8}  {'median':>8}  {'F SFD max':>9}  "
      f"{'over 1':>6}  {'F end max':>9}  {'loop max':>8}")
figures = {}
word_errors = {}
for symbol in (508, 254, 124, 62):
    for segments in (0, 1):
        generator = random.Random(f"fit-figures-{symbol}-{segments}")
        errors = [cfo.frame_float(symbol, generator.uniform(-40.0, 40.0), SYMBOL_SNR_DB, generator,
                                  sts_segments=segments) for _ in range(FRAMES)]
        fit_errors = sorted(abs(e[0]) for e in errors)
        figures[(symbol, segments)] = rms([e[0] for e in errors])
        word_errors[(symbol, segments)] = max(abs(e[2]) for e in errors)
        print(f"{symbol:>4}  {segments:>3}  {figures[(symbol, segments)]:8.4f}  "
              f"{fit_errors[int(0.9 * FRAMES)]:8.4f}  {fit_errors[FRAMES // 2]:8.4f}  "
              f"{word_errors[(symbol, segments)]:9.3f}  "
              f"{sum(abs(e[2]) > WORD_BOUND_PPM for e in errors):6d}  "
              f"{max(abs(e[1]) for e in errors):9.3f}  {max(abs(e[3]) for e in errors):8.3f}")

for symbol in MET_SYMBOLS:
    for segments in (0, 1):
        expect(f"F at the SFD at N = {symbol}, {segments} STS segments",
               word_errors[(symbol, segments)] <= WORD_BOUND_PPM,
               f"worst {word_errors[(symbol, segments)]:.3f} ppm")
        expect(f"fit RMS at N = {symbol}, {segments} STS segments",
               figures[(symbol, segments)] <= MODE_RMS_PPM, f"{figures[(symbol, segments)]:.4f}")
expect("fit at N = 62 with one STS segment", figures[(62, 1)] <= MODE_RMS_PPM,
       f"{figures[(62, 1)]:.4f}")

# ----------------------------------------------------------------------------
# Coarse error per mode and K, and the loop's pull-in range
# ----------------------------------------------------------------------------
print(f"{'N':>4}  {'K':>3}  {'coarse RMS':>10}  {'1 in 400':>8}")
for symbol, count in ((62, 4), (62, 12), (124, 4), (124, 6), (254, 4), (508, 4)):
    generator = random.Random(f"coarse-error-{symbol}-{count}")
    errors = sorted(abs(cfo.coarse_error_float(symbol, count, generator.uniform(-40.0, 40.0),
                                               SYMBOL_SNR_DB, generator)) for _ in range(8000))
    print(f"{symbol:>4}  {count:>3}  {rms(errors):10.2f}  {errors[int(0.9975 * len(errors))]:8.2f}")

print("frames of 100 with the fit over 3 ppm, coarse word off by the given ppm")
for symbol in (62, 124, 254, 508):
    row = []
    for error in (8.0, 12.0, 16.0, 20.0, 24.0, 28.0):
        generator = random.Random(f"pull-in-{symbol}-{error}")
        lost = 0
        for _ in range(100):
            ppm = generator.uniform(-40.0, 40.0)
            sign = 1 if generator.random() < 0.5 else -1
            lost += abs(cfo.frame_float(symbol, ppm, SYMBOL_SNR_DB, generator,
                                        coarse_error=sign * error)[0]) > 3.0
        row.append(f"{error:.0f} ppm: {lost:3d}")
    print(f"{symbol:>4}  " + "  ".join(row))

# ----------------------------------------------------------------------------
# Bound at N = 62: true coarse word and the template from the detection
# ----------------------------------------------------------------------------
generator = random.Random("fit-bound-62-0")
errors = [cfo.frame_float(62, generator.uniform(-40.0, 40.0), SYMBOL_SNR_DB, generator, bound=True)
          for _ in range(FRAMES)]
print(f"bound N = 62 without STS: fit RMS {rms([e[0] for e in errors]):.4f}, "
      f"F at the SFD worst {max(abs(e[2]) for e in errors):.3f} ppm")

# ----------------------------------------------------------------------------
# Short mode at the end-to-end bench's ratio, detection late in the preamble
# ----------------------------------------------------------------------------
SFD_16 = [-1, 0, -1, 1, 0, 1, -1, -1, 1, -1, 0, 1, -1, 1, -1, -1]
print(f"{'detect':>6}  {'F max':>6}  {'fit max':>7}   (N = 62, 64 + 16 symbols, 38 dB)")
for detect in (10, 20, 30, 40):
    generator = random.Random(f"fit-short-{detect}")
    errors = [cfo.frame_float(62, generator.uniform(-40.0, 40.0), 38.0, generator, detect=detect,
                              sfd=SFD_16) for _ in range(300)]
    print(f"{detect:>6}  {max(abs(e[1]) for e in errors):6.3f}  "
          f"{max(abs(e[0]) for e in errors):7.3f}")

expect("fit at N = 508 without STS", figures[(508, 0)] <= TARGET_PPM, f"{figures[(508, 0)]:.4f}")
expect("fit at N = 508 with one STS segment", figures[(508, 1)] <= TARGET_PPM,
       f"{figures[(508, 1)]:.4f}")

for failure in failures:
    print("FAIL", failure)
print(f"test_fit: {len(failures)} failures")
sys.exit(1 if failures else 0)
