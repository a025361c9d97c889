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
CFAR = 0x40
COMBINE = 4
AMPLITUDE = 80

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def legendre(length):
    squares = {(i * i) % length for i in range(1, length)}
    return [0] + [1 if i in squares else -1 for i in range(1, length)]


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


# ----------------------------------------------------------------------------
# Quiet channel: one stray step, then the preamble just after a round ends
# ----------------------------------------------------------------------------

def quiet_frame(code, spread, start, stray, count):
    symbol = len(code) * spread
    samples_i = np.zeros(count, dtype=np.int64)
    samples_q = np.zeros(count, dtype=np.int64)
    position = start
    while position + symbol <= count:
        for i, element in enumerate(code):
            samples_i[position + i * spread] += round(0.8 * AMPLITUDE) * element
            samples_q[position + i * spread] += round(0.6 * AMPLITUDE) * element
        position += symbol
    # An ADC value of 10 is the half-step value 20, which requantizes to 1
    if stray is not None:
        samples_i[stray] += 20
    return samples_i, samples_q


for spread, length in ((4, 127), (2, 127), (4, 31), (2, 31)):
    code = legendre(length)
    symbol = length * spread
    round_len = COMBINE * symbol
    start = 3 * round_len + 1
    stray = round_len + symbol + 10
    samples_i, samples_q = quiet_frame(code, spread, start, stray, start + 16 * symbol)
    mode = f"N = {symbol}"

    acquisition = rx.Acquisition(code, spread, COMBINE, CFAR)
    found, history, _ = acquisition.run(samples_i, samples_q)
    expect(f"{mode}: quiet channel detects", found is not None, "no detection")
    if found is not None:
        expect(f"{mode}: detection slot", found["slot"] == 0, f"slot {found['slot']}")
        expect(f"{mode}: detection round", found["round"] == 3, f"round {found['round']}")
    expect(f"{mode}: E of the quiet rounds", history[1]["noise"] == 0,
           f"E = {history[1]['noise']}")

    # Without the floor the stray round and the partial round form the pair
    acquisition.floor = 0
    unfloored, _, _ = acquisition.run(samples_i, samples_q)
    expect(f"{mode}: case reaches the wrong pair without the floor",
           unfloored is not None and unfloored["slot"] != 0 and unfloored["round"] == 2,
           f"{unfloored and (unfloored['round'], unfloored['slot'])}")

# ----------------------------------------------------------------------------
# Preamble on the air when the hunt starts: the first round is tested
# ----------------------------------------------------------------------------

rng = np.random.default_rng(23)
for spread, length in ((4, 127), (2, 127), (4, 31), (2, 31)):
    code = legendre(length)
    symbol = length * spread
    round_len = COMBINE * symbol
    mode = f"N = {symbol}"
    # start, label and the rounds in which the detection may come
    for start, label, rounds in ((0, "from the first sample", (1,)),
                                 (5 * spread + 1, "in the first symbol", (1,)),
                                 (round_len + 3, "just after round 0", (1, 2))):
        count = start + 12 * round_len
        samples_i, samples_q = quiet_frame(code, spread, start, None, count)
        samples_i += np.round(rng.normal(0, 16, count)).astype(np.int64)
        samples_q += np.round(rng.normal(0, 16, count)).astype(np.int64)
        acquisition = rx.Acquisition(code, spread, COMBINE, CFAR)
        found, history, _ = acquisition.run(samples_i, samples_q)
        expect(f"{mode}, preamble {label}: detects", found is not None, "no detection")
        if found is None:
            continue
        expect(f"{mode}, preamble {label}: detection round", found["round"] in rounds,
               f"round {found['round']}")
        expect(f"{mode}, preamble {label}: detection slot",
               found["slot"] == (start % symbol) // spread, f"slot {found['slot']}")
        expect(f"{mode}, preamble {label}: E from the first round",
               history[1]["noise"] == history[0]["sum"],
               f"E {history[1]['noise']}, sum {history[0]['sum']}")

# ----------------------------------------------------------------------------
# Noisy channel: E stays above the floor, so the floor changes no round
# ----------------------------------------------------------------------------

rng = np.random.default_rng(11)
for spread, length in ((4, 127), (2, 31)):
    code = legendre(length)
    symbol = length * spread
    count = 12 * COMBINE * symbol
    samples_i = np.round(rng.normal(0, 16, count)).astype(np.int64)
    samples_q = np.round(rng.normal(0, 16, count)).astype(np.int64)
    acquisition = rx.Acquisition(code, spread, COMBINE, 0x18)
    _, floored, _ = acquisition.run(samples_i, samples_q)
    acquisition.floor = 0
    _, plain, _ = acquisition.run(samples_i, samples_q)
    low = min(record["noise"] for record in floored if record["noise"] is not None)
    expect(f"N = {symbol}: noise above the floor", low > COMBINE * symbol >> 2, f"E {low}")
    expect(f"N = {symbol}: floor changes no round", floored == plain, "rounds differ")

if failures:
    for failure in failures:
        print(f"TEST FAILED: {failure}")
    sys.exit(1)
print("test_acq: all checks passed")
