#!/usr/bin/env python3
# ============================================================================
# test_fp.py : first-path refinement model against the pulse it assumes
# ============================================================================

import cmath
import math
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import fp, pulse  # noqa: E402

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
# Smeared single path: refined position and PDoA
# ----------------------------------------------------------------------------
def smeared_cir(position, width, gain, symbol=508):
    taps = np.arange(symbol)
    offsets = (np.arange(64) + 0.5) / 64 * width - width / 2
    shape = np.mean(pulse.pulse(taps[:, None] - position - offsets[None, :]), axis=1)
    values = gain * shape
    return [int(round(v.real)) for v in values], [int(round(v.imag)) for v in values]


generator = random.Random(0xF1F0)
peak_tap = 48
worst_index = 0
worst_pdoa = 0
worst_float = 0.0
for trial in range(60):
    span_bin = generator.randrange(fp.TABLE_BINS)
    width = fp.bin_width(span_bin)
    position = peak_tap + generator.uniform(-0.5, 0.5)
    phase = generator.uniform(-math.pi, math.pi)
    difference = generator.uniform(-0.5, 0.5)
    amplitude = 2 ** generator.uniform(14, 22)
    chain0 = smeared_cir(position, width, amplitude * cmath.exp(1j * phase))
    chain1 = smeared_cir(position, width, amplitude * cmath.exp(1j * (phase + 2 * math.pi * difference)))
    result = fp.first_path([chain0, chain1], 0, peak_tap, 0x40, 0x40, span_bin)
    index_error = abs(result["fp_index"] - 128 * position)
    pdoa_error = abs((result["pdoa"] - 65536 * difference + 32768) % 65536 - 32768)
    worst_index = max(worst_index, index_error)
    worst_pdoa = max(worst_pdoa, pdoa_error)
    estimate, turns = fp.refine_float([chain0, chain1], 0, result["lobe"] + peak_tap - 24,
                                      16 * span_bin + 8)
    worst_float = max(worst_float, abs(estimate - position) * 128)
expect("refined first path of a smeared path", worst_index <= 2.0, f"worst {worst_index:.2f} units")
expect("PDoA of a smeared path", worst_pdoa <= 16, f"worst {worst_pdoa:.1f} LSB")
expect("float refinement of a smeared path", worst_float <= 0.5, f"worst {worst_float:.3f} units")

# ----------------------------------------------------------------------------
# No edge: the peak tap without refinement
# ----------------------------------------------------------------------------
flat = ([0] * 508, [0] * 508)
flat[0][peak_tap] = 1000
result = fp.first_path([flat, flat], 0, peak_tap, 0x40, 0xFF, 0)
expect("single tap above the peak fraction", result["fp_index"] == 128 * peak_tap,
       f"{result['fp_index']}")

for line in failures:
    print(f"FAIL {line}")
print(f"test_fp: {len(failures)} failures, worst index {worst_index:.2f} units, "
      f"PDoA {worst_pdoa:.1f} LSB, float {worst_float:.3f} units")
sys.exit(1 if failures else 0)
