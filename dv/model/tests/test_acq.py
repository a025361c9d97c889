#!/usr/bin/env python3
# ============================================================================
# test_acq.py : acquisition requantizer and detection self-test
# ============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import rx  # noqa: E402

AGC_HIGH_MAX = 87
Q_MAX = 15

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def derotated(adc_i, adc_q, address):
    """Rotator output of one DC-free ADC sample at one phase address."""
    y_i = 2 * adc_i
    y_q = 2 * adc_q
    u_i = y_i * rx.COS_TABLE[address] + y_q * rx.SIN_TABLE[address]
    u_q = y_q * rx.COS_TABLE[address] - y_i * rx.SIN_TABLE[address]
    return rx.clamp((u_i + 256) >> 9, -512, 511), rx.clamp((u_q + 256) >> 9, -512, 511)


def unclipped(value):
    return abs((value + 8) >> 4) <= Q_MAX


# ----------------------------------------------------------------------------
# Requantizer
# ----------------------------------------------------------------------------

values = np.arange(-512, 512)
quantized = rx.requantize(values)
expect("requantizer range", quantized.min() == -Q_MAX and quantized.max() == Q_MAX,
       f"{quantized.min()} to {quantized.max()}")
inside = values[np.abs(values) <= 247]
expect("requantizer unclipped to 247", np.array_equal(rx.requantize(inside), (inside + 8) >> 4),
       "a part within 247 was clipped")
expect("requantizer clips at 248", not unclipped(248) and not unclipped(-249),
       f"q(248) = {(248 + 8) >> 4}, q(-249) = {(-249 + 8) >> 4}")

# Every sample at a level up to HIGH passes at every phase, one level more does not
worst = []
for level in (AGC_HIGH_MAX, AGC_HIGH_MAX + 1):
    largest = 0
    for adc_i in range(-level, level + 1):
        for adc_q in (-level, level):
            for address in range(256):
                for part in derotated(adc_i, adc_q, address):
                    largest = max(largest, abs(part))
                for part in derotated(adc_q, adc_i, address):
                    largest = max(largest, abs(part))
    worst.append(largest)
expect(f"level {AGC_HIGH_MAX} unclipped", unclipped(worst[0]) and unclipped(-worst[0]),
       f"largest part {worst[0]}")
expect(f"level {AGC_HIGH_MAX + 1} reaches the clamp", not unclipped(worst[1]),
       f"largest part {worst[1]}")

# Full-scale correlator output fits the 12-bit port
code = [1] * 127
full = rx.correlate(np.full(4 * 127 + 512, 15), code, 4)
expect("correlator full scale", full.max() == 1905 and full.max() < 2048, f"{full.max()}")


if failures:
    for failure in failures:
        print(f"TEST FAILED: {failure}")
    sys.exit(1)
print("test_acq: all checks passed")
