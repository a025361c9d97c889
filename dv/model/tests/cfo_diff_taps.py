#!/usr/bin/env python3
# ============================================================================
# cfo_diff_taps.py : coarse offset error against the DIFF tap range
# ============================================================================
"""Usage: python3 dv/model/tests/cfo_diff_taps.py [frames] [N]

Frames of the 31-chip modes at the accuracy-target level run from the channel through the front
end and correlator models, as in cfo_coarse_chain.py. The coarse word of the NVU-1 Offset Tracker
Specification, section 5.2, is formed from the DIFF projections over the specified taps 12 to 19
and over three later ranges of eight taps, and its error against the true offset is printed per
range, with the frames beyond 15 ppm and beyond the pull-in range of about 20 ppm. N selects one
of the two modes, 62 or 124.
"""

import math
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import cfo_coarse_chain as coarse_chain  # noqa: E402
import gen_sfd_inverted as chain  # noqa: E402
from nvu_model import cfo  # noqa: E402

RANGES = ((12, 19), (14, 21), (15, 22), (16, 23))
PULL_IN_PPM = 20.0


def main():
    frames = int(sys.argv[1]) if len(sys.argv) > 1 else 100
    symbols = [int(sys.argv[2])] if len(sys.argv) > 2 else [62, 124]
    print(f"{'N':>4}  {'taps':>8}  {'RMS, ppm':>8}  {'worst':>6}  {'beyond 15 ppm':>13}  "
          f"{'beyond 20 ppm':>13}")
    for symbol in symbols:
        prf_high = int(symbol == 62)
        count = cfo.coarse_symbols(symbol)
        generator = random.Random(f"diff-taps-{symbol}")
        errors = {taps: [] for taps in RANGES}
        for index in range(frames):
            ppm = generator.uniform(-40.0, 40.0)
            delay = generator.uniform(5.0, 30.0)
            phase = generator.uniform(0.0, 2 * math.pi)
            windows = coarse_chain.windows_after_detection(prf_high, ppm, delay, phase,
                                                           5000 + index, count)
            if windows is None:
                continue
            for low, high in RANGES:
                products = [sum((windows[u - 1][t].conjugate() * windows[u][t]
                                 for t in range(low, high + 1)), 0j)
                            for u in range(1, count + 1)]
                shifted = [chain.shifted(value) for value in products]
                word = cfo.coarse_word(0, sum(v[0] for v in shifted), sum(v[1] for v in shifted),
                                       symbol)
                errors[(low, high)].append(cfo.ppm_float(word) - ppm)
        for (low, high), values in errors.items():
            rms = math.sqrt(sum(v * v for v in values) / len(values))
            worst = max(abs(v) for v in values)
            wide = sum(abs(v) > 15.0 for v in values)
            beyond = sum(abs(v) > PULL_IN_PPM for v in values)
            print(f"{symbol:>4}  {low:>3} to {high:<2}  {rms:8.2f}  {worst:6.1f}  "
                  f"{wide:7d}/{len(values):<5}  {beyond:7d}/{len(values)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
