#!/usr/bin/env python3
# ============================================================================
# cfo_pull_in.py : offset pull-in requirement in every mode
# ============================================================================

import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import cfo  # noqa: E402

FRAMES = 400
SYMBOL_SNR_DB = 12.0
WORD_BOUND_PPM = 1.0
MODE_RMS_PPM = 0.25

failures = []

# Same draws as the figures of test_fit
print(f"{'N':>4}  {'STS':>3}  {'fit RMS':>8}  {'F SFD max':>9}  {'over 1':>6}")
for symbol in (508, 254, 124, 62):
    for segments in (0, 1):
        generator = random.Random(f"fit-figures-{symbol}-{segments}")
        errors = [cfo.frame_float(symbol, generator.uniform(-40.0, 40.0), SYMBOL_SNR_DB, generator,
                                  sts_segments=segments) for _ in range(FRAMES)]
        fit_rms = math.sqrt(sum(e[0] ** 2 for e in errors) / FRAMES)
        worst = max(abs(e[2]) for e in errors)
        over = sum(abs(e[2]) > WORD_BOUND_PPM for e in errors)
        print(f"{symbol:>4}  {segments:>3}  {fit_rms:8.4f}  {worst:9.3f}  {over:6d}")
        if over:
            failures.append(f"N = {symbol}, {segments} STS segments: F more than "
                            f"{WORD_BOUND_PPM} ppm off at the SFD in {over} of {FRAMES} frames, "
                            f"worst {worst:.3f} ppm")
        if fit_rms > MODE_RMS_PPM:
            failures.append(f"N = {symbol}, {segments} STS segments: CFO_PPM {fit_rms:.4f} ppm RMS "
                            f"against {MODE_RMS_PPM}")

for failure in failures:
    print("FAIL", failure)
print(f"cfo_pull_in: {len(failures)} failures")
sys.exit(1 if failures else 0)
