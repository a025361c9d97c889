#!/usr/bin/env python3
# ============================================================================
# cfo_coarse_chain.py : coarse offset error through the receive-chain model
# ============================================================================
"""Usage: python3 dv/model/tests/cfo_coarse_chain.py [frames]
       python3 dv/model/tests/cfo_coarse_chain.py bias [frames]

Frames of the 31-chip modes at the accuracy-target level run from the channel
through the front end and correlator models with NCO_INIT = 0. The DIFF
projections of the tracking windows after the detection, over the DIFF taps
as the SFD tracker model forms them, give the coarse word of the NVU-1 Offset
Tracker Specification, section 5.2, and its error against the true offset is
printed per mode. The same rule over all 32 taps is printed for comparison.

With bias, frames at 0 and +-20 ppm, at the level of the end-to-end bench and
at the target level, give the mean and RMS of the coarse error for K = 4 and
the K of the mode. Beside the rule as specified it prints the exact angle of
the same sum, the sum without the K/2 term, the sum without the requantizer
and the sum over all 32 taps, then the mean angle of single DIFF products by
the lane on which their window starts.
"""

import math
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import gen_sfd_inverted as chain  # noqa: E402
from nvu_model import air, cfo, channel, rx, sfd  # noqa: E402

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


# ----------------------------------------------------------------------------
# Bias study
# ----------------------------------------------------------------------------

# Path amplitude, noise per part and CFAR factor: end-to-end bench, accuracy target
LEVELS = {"bench": (40.0, 4.0, 0x40), "target": (chain.AMPLITUDE, SIGMA, chain.ACQ_CFAR)}
BIAS_OFFSETS = (0.0, 20.0, -20.0)
OUTLIER_PPM = 40.0


def bias_frame(prf_high, ppm, level, generator, seed):
    """DIFF products of the first windows after the detection per variant, and the window lanes."""
    spread = 2 if prf_high else 4
    symbol = 31 * spread
    amplitude, sigma, cfar = LEVELS[level]
    code = rx.code_elements(chain.CODE_WORDS, 31)
    delay = generator.uniform(5.0, 30.0)
    phase = generator.uniform(0.0, 2 * math.pi)
    lead = 400 + generator.randrange(20 * symbol)
    config = {"prf": air.PRF_HIGH if prf_high else air.PRF_LOW, "code": code, "psr": chain.PSR,
              "sfd": sfd.table_elements(sfd.EXAMPLE_SFD8, 8), "sts_segments": 0,
              "rate": air.RATE_LOW, "payload": None}
    header = air.shr(config)
    stream = np.zeros(lead + len(header) + 4 * symbol, dtype=np.int8)
    stream[lead:lead + len(header)] = header
    link = channel.default_channel()
    link.update({"paths": [(delay, amplitude * complex(math.cos(phase), math.sin(phase)))],
                 "ppm": ppm, "sigma": sigma, "seed": seed, "reference": lead})
    count = (len(stream) + 200) // 8 * 8
    adc_i, adc_q = channel.adc(channel.render(link, stream, count, antennas=1)[0], 0.0)
    samples_i, samples_q = chain.front_end(adc_i, adc_q, {})
    detection, _, _ = rx.Acquisition(code, spread, chain.ACQ_M, cfar).run(samples_i, samples_q)
    if detection is None:
        return None
    detect = detection["last_cycle"] + rx.ACQ_DET_LAT
    k = 1
    while (detection["peak_sample"] - 16 + k * symbol) // 8 < detect - rx.ACQ_CORR_LAT + 2 + k:
        k += 1
    starts = [detection["peak_sample"] - 16 + (k + u) * symbol for u in range(max(COUNTS) + 1)]

    # correlator over the run, with the requantizer and without it
    products = {}
    for name, requantize in (("rule", rx.requantize), ("float", lambda v: np.asarray(v) / 16.0)):
        corr = (rx.correlate(requantize(samples_i), code, spread, name == "rule")
                + 1j * rx.correlate(requantize(samples_q), code, spread, name == "rule"))
        windows = [corr[start:start + 32] for start in starts]
        for taps in ("diff", "all"):
            span = slice(sfd.DIFF_LO, sfd.DIFF_HI + 1) if taps == "diff" else slice(0, 32)
            products[name, taps] = [np.sum(np.conj(windows[u - 1][span]) * windows[u][span])
                                    for u in range(1, len(windows))]
    return products, [start % 8 for start in starts[1:]]


def coarse_errors(products, count, symbol, ppm):
    """Coarse error as specified, with the exact angle of the same sum, and without K/2."""
    shifted = [chain.shifted(complex(value)) for value in products[:count]]
    total_i = sum(v[0] for v in shifted)
    total_q = sum(v[1] for v in shifted)
    psr = air.PSR_MIN if count == cfo.COARSE_SHORT else cfo.COARSE_PSR_MIN
    rule = cfo.ppm_float(cfo.coarse_word(0, total_i, total_q, symbol, psr)) - ppm
    exact = ppm_of(complex(total_i + count // 2, total_q + count // 2), symbol) - ppm
    plain = ppm_of(complex(total_i, total_q), symbol) - ppm
    return rule, exact, plain


def summary(values):
    values = np.asarray(values)
    kept = values[np.abs(values) < OUTLIER_PPM]
    return (f"{kept.mean():+6.2f} {kept.std() / math.sqrt(len(kept)):4.2f} "
            f"{math.sqrt(np.mean(kept * kept)):5.2f} {len(values) - len(kept):2d}")


def bias_study(frames):
    variants = ("as specified", "exact angle", "without K/2", "no requantizer", "all 32 taps")
    print("coarse error in ppm per variant: mean, its standard error, RMS, frames beyond "
          f"{OUTLIER_PPM:.0f} ppm (left out)")
    print(f"{'N':>4} {'level':<6} {'ppm':>4} {'K':>3}  " + "  ".join(f"{v:<21}" for v in variants))
    for level in LEVELS:
        for prf_high in (1, 0):
            symbol = 62 if prf_high else 124
            for ppm in BIAS_OFFSETS:
                generator = random.Random(f"coarse-bias-{symbol}-{level}-{ppm:+.0f}")
                runs = [bias_frame(prf_high, ppm, level, generator, 2000 + index)
                        for index in range(frames)]
                runs = [run for run in runs if run is not None]
                turn = 2 * math.pi * ppm * 1e-6 * cfo.CARRIER_RATIO * symbol
                for count in sorted({4, cfo.coarse_symbols(symbol)}):
                    errors = [coarse_errors(products["rule", "diff"], count, symbol, ppm)
                              for products, _ in runs]
                    columns = [[e[0] for e in errors], [e[1] for e in errors],
                               [e[2] for e in errors],
                               [coarse_errors(p["float", "diff"], count, symbol, ppm)[0]
                                for p, _ in runs],
                               [coarse_errors(p["rule", "all"], count, symbol, ppm)[0]
                                for p, _ in runs]]
                    print(f"{symbol:>4} {level:<6} {ppm:>+4.0f} {count:>3}  "
                          + "  ".join(summary(column) for column in columns))

                # single DIFF products by the start lane of their later window
                angles = {}
                for products, lanes in runs:
                    for value, lane in zip(products["rule", "diff"], lanes):
                        angles.setdefault(lane, []).append(np.angle(value * np.exp(-1j * turn)))
                print(f"{'':>20}DIFF product angle by lane, mrad: " + ", ".join(
                    f"{lane}: {1e3 * np.mean(v):+.1f} +- {1e3 * np.std(v) / math.sqrt(len(v)):.1f}"
                    for lane, v in sorted(angles.items())) + f" ({len(runs)} frames)")
    return 0


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "bias":
        return bias_study(int(sys.argv[2]) if len(sys.argv) > 2 else 200)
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
