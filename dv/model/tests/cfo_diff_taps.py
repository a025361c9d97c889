#!/usr/bin/env python3
# ============================================================================
# cfo_diff_taps.py : coarse offset error against the DIFF tap mask
# ============================================================================
"""Usage: python3 dv/model/tests/cfo_diff_taps.py [frames] [N ...] [--seed NAME]

Frames of the 31-chip modes at the level of the figure runs (30 dB accumulated-CIR PNR) run from
the channel through the front end, acquisition and correlator models with NCO_INIT = 0. The coarse
word of the NVU-1 Offset Tracker Specification, section 5.2, is formed from the DIFF projections
over the specified taps 12 to 19, over other fixed masks, and over the taps that carry the most
power in the windows of the coarse sum, and its error against the true offset is printed per mask,
with the frames beyond 15 ppm and beyond the pull-in range of about 20 ppm.
"""

import math
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import sfd_det_check as chain  # noqa: E402
from nvu_model import air, cfo, channel, rx, sfd  # noqa: E402

PULL_IN_PPM = 20.0
FIXED = (("12 to 19", range(12, 20)), ("14 to 21", range(14, 22)), ("13 to 20", range(13, 21)),
         ("10 to 21", range(10, 22)), ("8 to 23", range(8, 24)), ("all 32", range(32)))
STRONGEST = (4, 6, 8)


def windows_after_detection(symbol, code, generator, seed):
    """Tracking windows from the first one after the detection, enough for the coarse sum, and
    the true offset, or None without a detection on the path."""
    spread, length, sigma = chain.MODES[symbol]
    ppm = generator.uniform(-40.0, 40.0)
    delay = generator.uniform(5.0, 30.0)
    phase = generator.uniform(0.0, 2 * math.pi)
    lead = 12 * symbol + generator.randrange(4 * symbol)
    config = {"prf": air.PRF_HIGH if spread == 2 else air.PRF_LOW, "code": code,
              "psr": chain.PSR, "sfd": sfd.table_elements(sfd.EXAMPLE_SFD8, 8),
              "sts_segments": 0, "rate": air.RATE_LOW, "payload": None}
    header = air.shr(config)[:chain.PSR * symbol]
    stream = np.zeros(lead + len(header))
    stream[lead:] = header
    link = channel.default_channel()
    link.update({"paths": [(delay, chain.AMPLITUDE * complex(math.cos(phase), math.sin(phase)))],
                 "ppm": ppm, "sigma": sigma, "seed": seed, "reference": lead})
    count = (len(stream) + 400) // 8 * 8
    adc_i, adc_q = channel.adc(chain.render(link, stream, count), 0.0)
    front = chain.FrontEnd(adc_i, adc_q)
    arrival = link["latency"] + lead + delay - 8
    found, _, _ = rx.Acquisition(code, spread, chain.ACQ_M, chain.ACQ_CFAR).run(front.out_i,
                                                                               front.out_q)
    if found is None:
        return None
    offset = (arrival - found["peak_sample"]) % symbol
    offset = offset - symbol if offset > symbol / 2 else offset
    if not -spread <= offset <= 2 * spread:
        return None
    detect = found["last_cycle"] + rx.ACQ_DET_LAT
    k = 1
    while (found["peak_sample"] - 16 + k * symbol) // 8 < detect - rx.ACQ_CORR_LAT + 2 + k:
        k += 1
    first = found["peak_sample"] - 16 + k * symbol
    windows = [chain.window_at(front, first + u * symbol, code, spread)
               for u in range(cfo.coarse_symbols(symbol) + 1)]
    return windows, ppm, offset


def coarse_error(windows, taps, symbol, ppm):
    products = [np.sum(np.conj(windows[u - 1][taps]) * windows[u][taps])
                for u in range(1, len(windows))]
    shifted = [(chain.sat24(int(v.real) >> 8), chain.sat24(int(v.imag) >> 8)) for v in products]
    word = cfo.coarse_word(0, sum(v[0] for v in shifted), sum(v[1] for v in shifted), symbol)
    return cfo.ppm_float(cfo.signed(word, 24)) - ppm


def main():
    arguments = sys.argv[1:]
    name = "diff-taps"
    if "--seed" in arguments:
        name = arguments[arguments.index("--seed") + 1]
        del arguments[arguments.index("--seed"):arguments.index("--seed") + 2]
    frames = int(arguments[0]) if arguments else 100
    symbols = [int(v) for v in arguments[1:]] or [62, 124]
    print(f"{'N':>4}  {'DIFF taps':<16}  {'RMS, ppm':>8}  {'worst':>6}  {'beyond 15 ppm':>13}  "
          f"{'beyond 20 ppm':>13}")
    for symbol in symbols:
        spread, length, _ = chain.MODES[symbol]
        code = rx.code_elements(chain.code_words(length), length)
        generator = random.Random(f"{name}-{symbol}")
        errors = {}
        seed = 5000 if name == "diff-taps" else 25000
        taken = 0
        while taken < frames:
            seed += 1
            result = windows_after_detection(symbol, code, generator, seed)
            if result is None:
                continue
            taken += 1
            windows, ppm, _ = result
            for name, taps in FIXED:
                errors.setdefault(name, []).append(
                    coarse_error(windows, np.array(list(taps)), symbol, ppm))

            # taps of the largest power summed over the windows of the coarse sum
            power = np.sum(np.abs(np.array(windows)) ** 2, axis=0)
            for count in STRONGEST:
                taps = np.sort(np.argsort(-power, kind="stable")[:count])
                errors.setdefault(f"strongest {count}", []).append(
                    coarse_error(windows, taps, symbol, ppm))
        for name, values in errors.items():
            values = np.array(values)
            rms = math.sqrt(float(np.mean(values ** 2)))
            print(f"{symbol:>4}  {name:<16}  {rms:8.2f}  {np.max(np.abs(values)):6.1f}  "
                  f"{int(np.sum(np.abs(values) > 15.0)):7d}/{len(values):<5}  "
                  f"{int(np.sum(np.abs(values) > PULL_IN_PPM)):7d}/{len(values)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
