#!/usr/bin/env python3
# ============================================================================
# test_timestamps.py : sequencer timestamp sum, rounding and register format
# ============================================================================

import math
import os
import random
import sys
from fractions import Fraction

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import cfo, seq  # noqa: E402

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


# ----------------------------------------------------------------------------
# Single rounding, half up, both signs
# ----------------------------------------------------------------------------
for offset, unit in ((0, 0), (3, 0), (4, 1), (11, 1), (12, 2), (-4, 0), (-5, -1), (-12, -1),
                     (-13, -2), (1023, 128), (-1024, -128)):
    expect(f"offset {offset} rounded", seq.round_to_unit(offset) == unit,
           f"{seq.round_to_unit(offset)} against {unit}")

generator = random.Random("timestamps")
for _ in range(20000):
    offset = generator.randrange(-(1 << 20), 1 << 20)
    exact = math.floor(Fraction(offset, 8) + Fraction(1, 2))
    expect(f"offset {offset} rounded half up", seq.round_to_unit(offset) == exact,
           f"{seq.round_to_unit(offset)}")

# ----------------------------------------------------------------------------
# A floored drift term rounds as its exact value would
# ----------------------------------------------------------------------------
# The term is floor(X / 2^17 n), and the sum with an integer first path is
# rounded once, so the result equals the rounding of the exact sum.
for _ in range(20000):
    count = generator.randrange(1, 1 << 14)
    change = generator.randrange(-(1 << 40), 1 << 40)
    index = generator.randrange(1 << 19)
    peak_tap = generator.randrange(512)
    term = cfo.drift_term(change, count, count - 1, 0, 1, 0)
    exact = Fraction(change, count << 17)
    if abs(exact) >= cfo.DRIFT_MAX:
        continue
    expected = math.floor((index + exact - 1024 * peak_tap) / 8 + Fraction(1, 2))
    seen = seq.round_to_unit(seq.arrival_offset(index, term, peak_tap))
    expect(f"sum rounded once, X {change}, n {count}", seen == expected,
           f"{seen} against {expected}")

# ----------------------------------------------------------------------------
# Mean rounding shift of a dithered point
# ----------------------------------------------------------------------------
# A sum that follows the truth at 1/1024 sample, the truth stepping by 1/D
# time unit over D frames. With D a multiple of 8 every residue of the sum
# occurs equally often, so the rounding adds exactly 1/16 unit to every point.
# With D = 4 it adds 0 or 1/8 unit, depending on where the point starts.
def rounding_shifts(frames):
    shifts = set()
    for start in range(64 * frames):
        total = Fraction(0)
        for step in range(frames):
            truth = Fraction(start, 64 * frames) + Fraction(step, frames)
            offset = math.floor(8 * truth + Fraction(1, 2))
            total += seq.round_to_unit(offset) - Fraction(offset, 8)
        shifts.add(total / frames)
    return shifts


for frames in (8, 16, 24):
    expect(f"rounding shift over {frames} frames", rounding_shifts(frames) == {Fraction(1, 16)},
           f"{sorted(rounding_shifts(frames))}")
expect("rounding shift over 4 frames", rounding_shifts(4) == {Fraction(0), Fraction(1, 8)},
       f"{sorted(rounding_shifts(4))}")

# ----------------------------------------------------------------------------
# Timestamp assembly and the register format
# ----------------------------------------------------------------------------
rmarker = (1 << 40) - 300
seen = seq.rx_timestamp(rmarker, 1024 * 40 + 517, -261, 40, 7000)
expected = (rmarker + ((517 - 261 + 4) >> 3) - 7000) % (1 << 40)
expect("RX_TS across the 40-bit wrap", seen == expected, f"{seen} against {expected}")
expect("offset before PEAK_TAP", seq.arrival_offset(1024 * 30, 0, 40) == -10240,
       f"{seq.arrival_offset(1024 * 30, 0, 40)}")
expect("offset in 21 bits", seq.arrival_offset((1 << 19) - 1, cfo.DRIFT_MAX, 0)
       == (1 << 19) - 1 + cfo.DRIFT_MAX, f"{seq.arrival_offset((1 << 19) - 1, cfo.DRIFT_MAX, 0)}")
for index, register in ((0, 0), (3, 0), (4, 1), (1024 * 48 + 515, 128 * 48 + 64),
                        (65535 * 8 + 3, 65535), (65535 * 8 + 4, 65535), ((1 << 19) - 1, 65535)):
    expect(f"FP_INDEX of wide index {index}", seq.index_register(index) == register,
           f"{seq.index_register(index)} against {register}")

results = seq.rx_results(1000 << 10, 48, 300, 1024 * 49 + 100, -700, 1024 * 49 + 300, -400,
                         True, 8, 1)
expected = {"rx_ts": (1000 << 10) + 128 + ((100 - 700 + 4) >> 3) - 300,
            "sts_ts": (1000 << 10) + 128 + ((300 - 400 + 4) >> 3) - 300,
            "fp_index": 128 * 49 + 13, "sts_fp_index": 128 * 49 + 38, "sts_valid": True,
            "attack": False, "difference": 500}
expect("frame results", results == expected, f"{results}")
results = seq.rx_results(0, 48, 0, 1024 * 49, 0, 1024 * 49 + 513, 0, True, 8, 1)
expect("STS beyond the smallest margin", (results["sts_valid"], results["attack"]) == (False, True),
       f"{results}")

for line in failures[:20]:
    print(f"FAIL {line}")
print(f"test_timestamps: {len(failures)} failures")
sys.exit(1 if failures else 0)
