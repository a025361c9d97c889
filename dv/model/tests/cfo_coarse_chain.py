#!/usr/bin/env python3
# ============================================================================
# cfo_coarse_chain.py : coarse offset error through the receive-chain model
# ============================================================================
"""Usage: python3 dv/model/tests/cfo_coarse_chain.py [frames]

Frames of the 31-chip modes at the accuracy-target level run from the channel
through the front end and correlator models with NCO_INIT = 0. The DIFF
projections of the tracking windows after the detection, over the DIFF taps
as the SFD tracker model forms them, give the coarse word of the NVU-1 Offset
Tracker Specification, section 5.2, and its error against the true offset is
printed per mode. The same rule over all 32 taps is printed for comparison.
"""

import math
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import gen_sfd_inverted as chain  # noqa: E402
from nvu_model import cfo, rx, sfd  # noqa: E402

SIGMA = 13.5733808
# Pull-in range of the fine loop in the float model, NVU-1 Offset Tracker Specification, 5.2
PULL_IN_PPM = {62: 20.0, 124: 20.0}
COUNTS = (4, 8, 12, 16, 24)


def windows_after_detection(prf_high, ppm, delay, phase, seed, count):
    """The first count + 1 tracking windows after the detection, or None without one."""
    spread = 2 if prf_high else 4
    symbol = 31 * spread
    code = rx.code_elements(chain.CODE_WORDS, 31)
    elements = sfd.table_elements(sfd.EXAMPLE_SFD8, 8)
    adc_i, adc_q, _ = chain.adc_samples(prf_high, ppm, delay, phase, SIGMA, seed, elements)
    samples_i, samples_q = chain.front_end(adc_i, adc_q, {})
    detection, _, _ = rx.Acquisition(code, spread, chain.ACQ_M, chain.ACQ_CFAR).run(samples_i,
                                                                                  samples_q)
    if detection is None:
        return None
    detect = detection["last_cycle"] + rx.ACQ_DET_LAT
    k = 1
    while (detection["peak_sample"] - 16 + k * symbol) // 8 < detect - rx.ACQ_CORR_LAT + 2 + k:
        k += 1
    first = detection["peak_sample"] - 16 + k * symbol
    return [chain.window_at(samples_i, samples_q, first + u * symbol, code, spread)
            for u in range(count + 1)]


def diff_products(prf_high, ppm, delay, phase, seed, count):
    """The first count DIFF products after the detection, over 32 taps and over the DIFF taps."""
    windows = windows_after_detection(prf_high, ppm, delay, phase, seed, count)
    if windows is None:
        return None
    whole = [sfd.projection(windows[u - 1], windows[u]) for u in range(1, count + 1)]
    peak = [sfd.projection(windows[u - 1], windows[u], diff=True) for u in range(1, count + 1)]
    return whole, peak


def ppm_of(total, symbol):
    return math.atan2(total.imag, total.real) / (2 * math.pi) / symbol / (
        cfo.CARRIER_RATIO * 1e-6)


def main():
    frames = int(sys.argv[1]) if len(sys.argv) > 1 else 60
    print(f"{'N':>4}  {'rule':<22}  {'RMS':>6}  {'worst':>6}  {'over the range':>14}")
    for prf_high in (1, 0):
        symbol = 62 if prf_high else 124
        generator = random.Random(f"coarse-chain-{symbol}")
        errors = {}
        for index in range(frames):
            ppm = generator.uniform(-40.0, 40.0)
            delay = generator.uniform(5.0, 30.0)
            phase = generator.uniform(0.0, 2 * math.pi)
            products = diff_products(prf_high, ppm, delay, phase, 1000 + index, max(COUNTS))
            if products is None:
                errors.setdefault("no detection", []).append(0.0)
                continue
            whole, peak = products

            # the rule of section 5.2 on the truncated projections
            count = cfo.coarse_symbols(symbol)
            for name, products in (("section 5.2", peak), ("5.2 on 32 taps", whole)):
                shifted = [chain.shifted(value) for value in products[:count]]
                word = cfo.coarse_word(0, sum(v[0] for v in shifted),
                                       sum(v[1] for v in shifted), symbol)
                errors.setdefault(f"{name}, K = {count}", []).append(
                    cfo.ppm_float(word) - ppm)

            # float sums for other counts, over every tap and over the peak taps
            for total_count in COUNTS:
                errors.setdefault(f"32 taps, K = {total_count}", []).append(
                    ppm_of(sum(whole[:total_count]), symbol) - ppm)
                errors.setdefault(f"taps {sfd.DIFF_LO} to {sfd.DIFF_HI}, K = {total_count}",
                                  []).append(
                    ppm_of(sum(peak[:total_count]), symbol) - ppm)
        for rule, values in errors.items():
            rms = math.sqrt(sum(v * v for v in values) / len(values))
            worst = max(abs(v) for v in values)
            over = sum(abs(v) > PULL_IN_PPM[symbol] for v in values)
            print(f"{symbol:>4}  {rule:<22}  {rms:6.2f}  {worst:6.2f}  {over:10d}/{len(values)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
