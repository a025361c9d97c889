#!/usr/bin/env python3
# ============================================================================
# acq_noise_rounds.py : acquisition rounds on noise against the CFAR factor
# ============================================================================
"""Usage: python3 dv/model/tests/acq_noise_rounds.py [rounds]

Noise alone, at the level of the figure runs e2e_figures_n62, e2e_figures_n124 and
e2e_figures_n254 and of the target run, goes through the channel, front-end and acquisition
models. For several CFAR factors the script prints the rounds that pass the detection test and the
pairs of successive passing rounds, each of which is a detection when the receiver hunts ahead of
a preamble.
"""

import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import channel, rx  # noqa: E402

CODES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases",
                     "example_codes.svh")
COMBINE = 4
FACTORS = (26, 28, 30, 32)

# (name, spread, code length, noise sigma of the figure run)
MODES = (("N = 62, 31 chips", 2, 31, 10.5487756),
         ("N = 124, 31 chips", 4, 31, 12.4810052),
         ("N = 254, 127 chips", 2, 127, 27.301807),
         ("N = 508, 127 chips", 4, 127, 26.9383865))


def code_words(length):
    words = {}
    with open(CODES) as handle:
        for match in re.finditer(r"EXAMPLE_CODE(\d+)_(\d)\s*=\s*32'h([0-9A-F_]+)", handle.read()):
            if int(match.group(1)) == length:
                words[int(match.group(2))] = int(match.group(3).replace("_", ""), 16)
    return sum(word << (32 * index) for index, word in words.items())


def noise_samples(count, sigma):
    link = channel.default_channel()
    link.update({"paths": [(10.0, 0j)], "ppm": 0.0, "sigma": sigma, "seed": 4242,
                 "reference": 0})
    adc_i, adc_q = channel.adc(channel.render(link, np.zeros(count, dtype=np.int8), count,
                                              antennas=1)[0], 0.0)
    front = rx.FrontEnd(0, 16, 0x60, 0x18, 8)
    samples_i = []
    samples_q = []
    for cycle in range(len(adc_i) // 8):
        lanes = slice(8 * cycle, 8 * cycle + 8)
        out = front.step(list(adc_i[lanes]), list(adc_q[lanes]), rx_start=cycle == 0,
                         nco_load=cycle == 0, nco_word=0)
        if cycle:
            samples_i.extend(out["i"])
            samples_q.extend(out["q"])
    return samples_i, samples_q


def main():
    rounds = int(sys.argv[1]) if len(sys.argv) > 1 else 1000
    print(f"{'mode':<20}  {'CFAR':>5}  {'rounds':>6}  {'passing':>7}  {'pairs':>5}  "
          f"{'mean peak/E':>11}")
    for name, spread, length, sigma in MODES:
        code = rx.code_elements(code_words(length), length)
        count = (rounds * COMBINE * spread * length + 1024) // 8 * 8
        samples_i, samples_q = noise_samples(count, sigma)
        for factor in FACTORS:
            _, history, _ = rx.Acquisition(code, spread, COMBINE, factor).run(samples_i,
                                                                              samples_q)

            # the first rounds set the noise estimate
            tested = [r for r in history if r["noise"] and not r["dirty"]][2:]
            ratios = [length * int(r["peak"]) / int(r["noise"]) for r in tested]
            passing = [16 * ratio > factor for ratio in ratios]
            pairs = sum(a and b for a, b in zip(passing, passing[1:]))
            print(f"{name:<20}  {factor / 16:5.3f}  {len(tested):6d}  {sum(passing):7d}  "
                  f"{pairs:5d}  {np.mean(ratios):11.3f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
