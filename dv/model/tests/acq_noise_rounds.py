#!/usr/bin/env python3
# ============================================================================
# acq_noise_rounds.py : acquisition rounds on noise against the CFAR factor
# ============================================================================
"""Usage: python3 dv/model/tests/acq_noise_rounds.py [rounds] [frames]

Noise alone, at the level of the figure runs e2e_figures_n62, e2e_figures_n124 and
e2e_figures_n254 and of the target run, goes through the channel, front-end and acquisition
models. For each CFAR factor the script prints the rounds that pass the detection test and the
pairs of successive passing rounds, each of which is a detection when the receiver hunts ahead of
a preamble, as a rate per round. Preamble frames at the same level (64 symbols after a lead of
12 to 16 symbols of noise) give, for each factor, the frames detected on their path, detected
elsewhere or not detected, and the latest preamble symbol at which a detection on the path is
made.
"""

import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import sfd_det_check as chain  # noqa: E402
from nvu_model import air, channel, rx, sfd  # noqa: E402

COMBINE = 4
FACTORS = tuple(range(24, 34))

MODES = tuple((f"N = {symbol}, {length} chips", spread, length, sigma)
              for symbol, (spread, length, sigma) in chain.MODES.items())
code_words = chain.code_words


def front_end(stream, sigma, seed, lead=0, ppm=0.0, delay=0.0, phase=0.0):
    """Front-end output of one antenna for a stream, NCO at zero."""
    link = channel.default_channel()
    link.update({"paths": [(delay, chain.AMPLITUDE * np.exp(1j * phase))], "ppm": ppm,
                 "sigma": sigma, "seed": seed, "reference": lead})
    count = (len(stream) + 400) // 8 * 8
    adc_i, adc_q = channel.adc(chain.render(link, stream, count), 0.0)
    front = chain.FrontEnd(adc_i, adc_q)
    return front.out_i, front.out_q, link["latency"] + lead + delay - 8


def round_ratios(history, length):
    """Lc x peak / E of every tested round, in order, None for a round not tested."""
    return [length * int(r["peak"]) / int(r["noise"])
            if r["noise"] and not r["dirty"] else None for r in history]


# ----------------------------------------------------------------------------
# Noise rounds
# ----------------------------------------------------------------------------

def noise_rounds(spread, length, sigma, rounds):
    code = rx.code_elements(code_words(length), length)
    count = rounds * COMBINE * spread * length + 1024
    samples_i, samples_q, _ = front_end(np.zeros(count), sigma, 4242)
    _, history, _ = rx.Acquisition(code, spread, COMBINE, FACTORS[0]).run(samples_i, samples_q)

    # the first rounds set the noise estimate
    ratios = [r for r in round_ratios(history, length) if r is not None][2:]
    rows = []
    for factor in FACTORS:
        passing = [16 * ratio > factor for ratio in ratios]
        pairs = sum(a and b for a, b in zip(passing, passing[1:]))
        rows.append((factor, len(ratios), sum(passing), pairs))
    return rows, float(np.mean(ratios))


# ----------------------------------------------------------------------------
# Preamble frames
# ----------------------------------------------------------------------------

def detections(spread, length, sigma, frames, name):
    """Per factor: frames detected on the path, elsewhere, not at all, and the preamble symbols
    of the detections on the path."""
    code = rx.code_elements(code_words(length), length)
    symbol = spread * length
    config = {"prf": air.PRF_HIGH if spread == 2 else air.PRF_LOW, "code": code,
              "psr": chain.PSR, "sfd": sfd.table_elements(sfd.EXAMPLE_SFD8, 8),
              "sts_segments": 0, "rate": air.RATE_LOW, "payload": None}
    header = air.shr(config)[:chain.PSR * symbol]
    generator = random.Random(f"acq-rounds-{name}")
    tally = {factor: [0, 0, 0, []] for factor in FACTORS}
    for index in range(frames):
        lead = 12 * symbol + generator.randrange(4 * symbol)
        stream = np.zeros(lead + len(header))
        stream[lead:] = header
        samples_i, samples_q, arrival = front_end(
            stream, sigma, 90000 + index, lead, generator.uniform(-40.0, 40.0),
            generator.uniform(5.0, 30.0), generator.uniform(0.0, 2 * np.pi))
        for factor in FACTORS:
            found, _, _ = rx.Acquisition(code, spread, COMBINE, factor).run(samples_i,
                                                                             samples_q)
            row = tally[factor]
            if found is None:
                row[2] += 1
                continue
            offset = (arrival - found["peak_sample"]) % symbol
            offset = offset - symbol if offset > symbol / 2 else offset
            if -spread <= offset <= 2 * spread:
                row[0] += 1
                row[3].append(round((found["peak_sample"] - arrival) / symbol))
            else:
                row[1] += 1
    return tally


def main():
    rounds = int(sys.argv[1]) if len(sys.argv) > 1 else 4000
    frames = int(sys.argv[2]) if len(sys.argv) > 2 else 200
    print(f"{'mode':<20}  {'CFAR':>6}  {'rounds':>6}  {'passing':>7}  {'pairs':>5}  "
          f"{'per round':>9}  {'on path':>7}  {'elsewhere':>9}  {'missed':>6}  "
          f"{'symbol, median':>14}  {'99 %':>4}  {'latest':>6}")
    for name, spread, length, sigma in MODES:
        rows, mean = noise_rounds(spread, length, sigma, rounds)
        tally = detections(spread, length, sigma, frames, name)
        for factor, tested, passing, pairs in rows:
            good, other, missed, symbols = tally[factor]
            late = [int(np.median(symbols)), int(np.quantile(symbols, 0.99)),
                    max(symbols)] if symbols else [0, 0, 0]
            print(f"{name:<20}  {factor / 16:6.4f}  {tested:6d}  {passing:7d}  {pairs:5d}  "
                  f"{pairs / tested:9.2e}  {good:7d}  {other:9d}  {missed:6d}  {late[0]:14d}  "
                  f"{late[1]:4d}  {late[2]:6d}")
        print(f"{name:<20}  mean noise round ratio {mean:.3f}, {frames} preamble frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
