#!/usr/bin/env python3
# ============================================================================
# sfd_guard_study.py : SFD confirm guard on genuine and inverted frames
# ============================================================================
"""Usage: python3 dv/model/tests/sfd_guard_study.py [frames]

Float frames of the symbol-level tracker model (sfd.frame_float, example table of 8 symbols,
SFD_CFG = 0x6000_0040) at 12 and 9 dB per symbol give the genuine frames that the confirm guard
of the NVU-1 SFD Unit Specification, section 7.2, cancels, for several values of the fraction
NVU_SFD_CONF_FRAC. Frames whose projections turn against the template after 12 preamble symbols,
as when the offset loop settles half a turn off, give the commits off the SFD that are confirmed.
"""

import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import sfd  # noqa: E402

FRACTIONS = (32, 64, 96)
TURNED_AFTER = 12
SFD_AT = 40


def inverted_frame(generator, snr_db):
    """Tracker over windows that turn half a turn after TURNED_AFTER symbols."""
    shape = sfd.window_shape(generator.uniform(0, 1))
    sigma = math.sqrt(10 ** (-snr_db / 10) / 2)

    def window(polarity):
        return [polarity * v + complex(generator.gauss(0, sigma), generator.gauss(0, sigma))
                for v in shape]

    elements = sfd.table_elements(sfd.EXAMPLE_SFD8, 8)
    polarities = ([1] * TURNED_AFTER + [-1] * (SFD_AT - TURNED_AFTER) + [-e for e in elements]
                  + [0] * 4)
    tracker = sfd.Tracker(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, window(1))
    for polarity in polarities:
        if tracker.step(window(polarity)) is not None:
            break
    return tracker


def main():
    frames = int(sys.argv[1]) if len(sys.argv) > 1 else 2000
    default = sfd.CONF_FRAC
    print(f"{'CONF_FRAC':>9}  {'lost at 12 dB':>13}  {'lost at 9 dB':>12}  "
          f"{'turned, confirmed off the SFD':>29}")
    for fraction in FRACTIONS:
        sfd.CONF_FRAC = fraction
        lost = []
        for snr_db in (12.0, 9.0):
            generator = random.Random(f"guard-{snr_db}")
            count = 0
            for _ in range(frames):
                outcome, _ = sfd.frame_float(generator, sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG,
                                             snr_db, fraction=generator.uniform(0, 1),
                                             phase=generator.uniform(0, 6.283))
                count += outcome != ("confirm", 48)
            lost.append(count)
        generator = random.Random("guard-turned")
        wrong = 0
        for _ in range(frames):
            tracker = inverted_frame(generator, 12.0)
            wrong += (tracker.outcome is not None and tracker.outcome[0] == "confirm"
                      and tracker.outcome[1] != SFD_AT)
        print(f"{fraction:9d}  {lost[0]:6d}/{frames:<6d}  {lost[1]:5d}/{frames:<6d}  "
              f"{wrong:22d}/{frames}")
    sfd.CONF_FRAC = default
    return 0


if __name__ == "__main__":
    sys.exit(main())
