#!/usr/bin/env python3
# ============================================================================
# test_sfd.py : SFD decision model, soft and mismatch rules
# ============================================================================

import cmath
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import cfo, pulse, sfd  # noqa: E402

failures = []
HARD_ERRS2 = 2 << 16
TABLES = [(sfd.EXAMPLE_SFD8, 8), (0x0000F47C, 8), (sfd.EXAMPLE_SFD16, 16)]


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def flip_last(table, count):
    last = (table >> (2 * (count - 1))) & 3
    flipped = 3 if last == 1 else 1
    return (table & ~(3 << (2 * (count - 1)))) | (flipped << (2 * (count - 1)))


def integer_frame(table, count, config, sent=None, preamble=40, scale=4096, last_gain=1.0):
    """Noise-free integer windows; sent is the table transmitted, the receiver's by default."""
    shape = [round(scale * v) for v in sfd.window_shape(0.3)]
    elements = sfd.table_elements(table if sent is None else sent, count)
    gains = [1.0] * preamble + elements[:-1] + [elements[-1] * last_gain, 0.0, 0.0]
    tracker = sfd.Tracker(table, count, config, [complex(v, 0) for v in shape])
    for gain in gains:
        outcome = tracker.step([complex(round(gain * v), 0) for v in shape])
        if outcome is not None:
            return outcome, tracker
    return None, tracker


# ----------------------------------------------------------------------------
# Configuration fields
# ----------------------------------------------------------------------------
expect("target setting", sfd.config_fields(sfd.TARGET_SFD_CFG) == (64, 128, 0, 8, 96),
       f"{sfd.config_fields(sfd.TARGET_SFD_CFG)}")
expect("reset setting", sfd.config_fields(0) == (128, 128, 0, 8, 0), f"{sfd.config_fields(0)}")

# ----------------------------------------------------------------------------
# Soft sum and threshold
# ----------------------------------------------------------------------------
elements = [-1, 0, -1, 1, 0, 1, -1]
values = [-100, 7, -90, 80, -5, 95, -110]
expect("soft sum", sfd.soft_sum(values, elements) == 100 - 7 + 90 + 80 - 5 + 95 + 110,
       f"{sfd.soft_sum(values, elements)}")
total = sfd.soft_sum(values, elements)
expect("threshold met with equality", sfd.soft_match(values, elements, 96, 256 * total // (96 * 5)),
       "no commit")
expect("threshold one above", not sfd.soft_match(values, elements, 96, 256 * total // (96 * 5) + 2),
       "commit")
expect("clean preamble scores -3 projections",
       sfd.soft_sum([10] * 7, elements) == -30, f"{sfd.soft_sum([10] * 7, elements)}")

# The soft sum and the symbol before it take template projections only, never the FIRST window
tracker = sfd.Tracker(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, [1 + 0j] * 32)
tracker.values = [1000 * s for s in sfd.table_elements(sfd.EXAMPLE_SFD8, 8)[:7]] * 2
expect("soft test without the FIRST window", not tracker.matches(6, 1000), "commit")
sums = [0] + tracker.values[:7]
tracker.values = sums
expect("soft test with the FIRST window before its sum", not tracker.matches(7, 1000), "commit")
tracker.values = [0] + sums
expect("soft test on template projections", tracker.matches(8, 1000), "no commit")
tracker.soft = 0
tracker.decisions = [s for s in sfd.table_elements(sfd.EXAMPLE_SFD8, 8)[:7]]
expect("mismatch test counts the FIRST window", tracker.matches(6, 1000), "no commit")
tracker.silent_first = True
expect("mismatch test without a decision on a FIRST window of n = 0", not tracker.matches(6, 1000),
       "commit")

# ----------------------------------------------------------------------------
# DIFF projections over taps 14 to 21 only
# ----------------------------------------------------------------------------
generator = random.Random("diff-peak-taps")
peak = range(sfd.DIFF_LO, sfd.DIFF_HI + 1)


def noisy_window(scale):
    return [complex(generator.randint(-scale, scale), generator.randint(-scale, scale))
            for _ in range(sfd.WINDOW_TAPS)]


previous = noisy_window(3000)
window = noisy_window(3000)
outside = [w if t in peak else complex(-w.imag, w.real) + 977 for t, w in enumerate(window)]
peak_sum = sum(previous[t].conjugate() * window[t] for t in peak)
whole_sum = sum(p.conjugate() * w for p, w in zip(previous, window))
expect("DIFF projection over the peak taps", sfd.projection(previous, window, diff=True) == peak_sum,
       f"{sfd.projection(previous, window, diff=True)} against {peak_sum}")
expect("DIFF projection ignores the other taps",
       sfd.projection(previous, outside, diff=True) == peak_sum,
       f"{sfd.projection(previous, outside, diff=True)} against {peak_sum}")
expect("template projection over all taps", sfd.projection(previous, window) == whole_sum,
       f"{sfd.projection(previous, window)} against {whole_sum}")

# the FIRST window is projected onto the previous window, E kept over all taps
tracker = sfd.Tracker(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, previous)
energy = sum(v.real ** 2 + v.imag ** 2 for v in previous)
expect("E of the previous window over all taps", tracker.energy == energy,
       f"{tracker.energy} against {energy}")
expect("projection before the FIRST update", tracker.project(outside) == peak_sum,
       f"{tracker.project(outside)} against {peak_sum}")
tracker.step(outside)
expect("soft value of the FIRST window", tracker.values[0] == peak_sum.real,
       f"{tracker.values[0]} against {peak_sum.real}")
threshold = 128 * energy
want = 1 if 256 * peak_sum.real > threshold else -1 if 256 * peak_sum.real < -threshold else 0
expect("decision of the FIRST window", tracker.decisions[0] == want,
       f"{tracker.decisions[0]} against {want}")
following = noisy_window(3000)
template_sum = sum(p.conjugate() * w for p, w in zip(outside, following))
tracker.step(following)
expect("template projection after the FIRST update", tracker.values[1] == template_sum.real,
       f"{tracker.values[1]} against {template_sum.real}")

# ----------------------------------------------------------------------------
# Noise-free frames: commit on the SFD, confirm, cancel on a wrong last symbol
# ----------------------------------------------------------------------------
for table, count in TABLES:
    for config in (sfd.TARGET_SFD_CFG, HARD_ERRS2, 0):
        outcome, tracker = integer_frame(table, count, config)
        expect(f"table {table:08x} SFD_CFG {config:08x}: confirmed on the SFD",
               outcome == ("confirm", 40), f"{outcome}, events {tracker.events}")
        outcome, tracker = integer_frame(table, count, config, sent=flip_last(table, count))
        expect(f"table {table:08x} SFD_CFG {config:08x}: wrong last symbol cancels",
               outcome == ("cancel", 40), f"{outcome}, events {tracker.events}")

# The soft rule confirms a last symbol from 0.125 of the template energy on
table, count = sfd.EXAMPLE_SFD8, 8
outcome, _ = integer_frame(table, count, sfd.TARGET_SFD_CFG, last_gain=0.15)
expect("last symbol at 0.15, soft rule", outcome == ("confirm", 40), f"{outcome}")
outcome, _ = integer_frame(table, count, sfd.TARGET_SFD_CFG, last_gain=0.1)
expect("last symbol at 0.1, soft rule", outcome == ("cancel", 40), f"{outcome}")
outcome, _ = integer_frame(table, count, HARD_ERRS2, last_gain=0.2)
expect("weak last symbol, mismatch rule", outcome == ("cancel", 40), f"{outcome}")

# ----------------------------------------------------------------------------
# Confirm guard
# ----------------------------------------------------------------------------
# A table ending in 0 confirms on its last nonzero element, and one ending in two
# equal elements cancels a commit forced one symbol early or late.
ENDS_ZERO = 0x00003C73


class ForcedCommit(sfd.Tracker):
    """Tracker whose commit test passes on one symbol only."""

    def __init__(self, table, at):
        super().__init__(table, 8, sfd.TARGET_SFD_CFG, [1 + 0j] * 32)
        self.at = at

    def matches(self, c, energy):
        return c == self.at


for table in (ENDS_ZERO, sfd.EXAMPLE_SFD8):
    elements = sfd.table_elements(table, 8)
    for config in (sfd.TARGET_SFD_CFG, HARD_ERRS2):
        outcome, tracker = integer_frame(table, 8, config)
        expect(f"table {table:08x} SFD_CFG {config:08x}: confirmed on the SFD",
               outcome == ("confirm", 40), f"{outcome}, events {tracker.events}")
    h = sfd.last_nonzero(elements)
    expect(f"table {table:08x}: last nonzero element", elements[h] != 0
           and all(e == 0 for e in elements[h + 1:]), f"{elements}, h {h}")
    shape = [round(4096 * v) for v in sfd.window_shape(0.3)]
    gains = [1.0] * 40 + [float(e) for e in elements] + [0.0] * 3
    for shift in (-1, 0, 1):
        tracker = ForcedCommit(table, 46 + shift)
        for gain in gains:
            if tracker.step([complex(round(gain * v), 0) for v in shape]) is not None:
                break
        want = "confirm" if shift == 0 else "cancel"
        expect(f"table {table:08x}: commit forced {shift:+d} symbol, {want}",
               tracker.outcome == (want, 40 + shift), f"{tracker.outcome}, events {tracker.events}")

tracker = sfd.Tracker(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, [1 + 0j] * 32)
energy = 1 << 20
values = [0] * 10 + [energy * e for e in sfd.table_elements(sfd.EXAMPLE_SFD8, 8)]
sums = [sfd.soft_sum(values[c - 6:c + 1], tracker.elements[:-1]) for c in (15, 16, 17)]
eighth = energy // 8
quarter = energy // 4
expect("guard at exactly 0.125 of the energy",
       sfd.confirm_guard(-1, -eighth, quarter, energy, sums), f"{sums}")
expect("guard with the preamble symbol at exactly 0.25 of the energy",
       sfd.confirm_guard(-1, -energy, quarter, energy, sums), f"{sums}")
expect("guard with the preamble symbol one below 0.25 of the energy",
       not sfd.confirm_guard(-1, -energy, quarter - 1, energy, sums), f"{sums}")
expect("guard one below 0.125 of the energy",
       not sfd.confirm_guard(-1, -eighth + 1, energy, energy, sums), f"{sums}")
expect("guard with the preamble symbol at 0",
       not sfd.confirm_guard(-1, -energy, 0, energy, sums), f"{sums}")
expect("guard with the preamble symbol below 0",
       not sfd.confirm_guard(-1, -energy, -energy, energy, sums), f"{sums}")
expect("guard with a gap of exactly 2 E",
       sfd.confirm_guard(1, energy, energy, energy,
                         (sums[1] - 2 * energy, sums[1], sums[1] - 2 * energy)), f"{sums}")
expect("guard with a gap one below 2 E",
       not sfd.confirm_guard(1, energy, energy, energy,
                             (sums[1] - 2 * energy + 1, sums[1], sums[2])), f"{sums}")

# a table ending in 0 needs a quiet last symbol under either rule
for config in (sfd.TARGET_SFD_CFG, HARD_ERRS2):
    shape = [round(4096 * v) for v in sfd.window_shape(0.3)]
    elements = sfd.table_elements(ENDS_ZERO, 8)
    for last, want in ((0.0, "confirm"), (1.0, "cancel"), (-1.0, "cancel")):
        tracker = sfd.Tracker(ENDS_ZERO, 8, config, [complex(v, 0) for v in shape])
        gains = [1.0] * 40 + [float(e) for e in elements[:-1]] + [last, 0.0, 0.0]
        for gain in gains:
            if tracker.step([complex(round(gain * v), 0) for v in shape]) is not None:
                break
        expect(f"table ending in 0, last symbol {last:+.0f}, SFD_CFG {config:08x}",
               tracker.outcome == (want, 40), f"{tracker.outcome}, events {tracker.events}")

# ----------------------------------------------------------------------------
# SFD table rules
# ----------------------------------------------------------------------------
for table, count, sums, turned in ((sfd.EXAMPLE_SFD8, 8, [-5, 5, -3], [-3, 3]),
                                   (sfd.EXAMPLE_SFD16, 16, [-5, 11, -5], [])):
    elements = sfd.table_elements(table, count)
    got = [sfd.clean_sum(elements, d) for d in (-1, 0, 1)]
    expect(f"table {table:08x}: Yc(-1), Yc(0), Yc(+1)", got == sums, f"{got}")
    nonzero = sum(1 for e in elements[:-1] if e)
    reached = [d for d in range(-count, count + 1)
               if d and 256 * sfd.clean_sum(elements, d, -1) >= 96 * nonzero]
    expect(f"table {table:08x}: inverted alignments at the SOFT = 96 threshold", reached == turned,
           f"{reached}")
    expect(f"table {table:08x}: meets the rules", sfd.table_faults(elements, 96) == [],
           f"{sfd.table_faults(elements, 96)}")
expect("table of +1 ahead of the last element",
       "no element other than +1 among the first S-1" in sfd.table_faults([1] * 7 + [-1], 96), "")
expect("table of zeros", sfd.table_faults([0] * 8, 96) == ["no nonzero element"], "")

# ----------------------------------------------------------------------------
# Detection check
# ----------------------------------------------------------------------------
expect("DET_CFG defaults", sfd.det_fields(0) == (131, 7), f"{sfd.det_fields(0)}")
expect("DET_CFG fields", sfd.det_fields(0x0000_0C90) == (0x90, 12), f"{sfd.det_fields(0xC90)}")
expect("DET_CFG SYMS limited to 64", sfd.det_fields(0x0000_FF01) == (1, 64),
       f"{sfd.det_fields(0xFF01)}")
expect("windows untested after the check", [sfd.untested_after_check(n)
                                             for n in (62, 124, 254, 508)] == [1, 0, 0, 0],
       f"{[sfd.untested_after_check(n) for n in (62, 124, 254, 508)]}")
looks = [sfd.second_look_count(d, n) for d, n in ((1, 62), (1, 124), (2, 62), (6, 62), (6, 254),
                                                   (32, 508), (4, None))]
expect("template count at the second look", looks == [3, 2, 4, 12, 12, 64, 8], f"{looks}")

# 240 S >= F (E - S): a peak of 31 beside 31 others of 1, with F placing it exactly on the line
flat = [1 + 0j] * 32
for peak, spread, verdict in ((16, 2, "pass"), (15, 2, "pass"), (14, 2, "restart"),
                              (19, 2, "pass"), (20, 2, "restart"), (14, 4, "pass"),
                              (13, 4, "restart"), (22, 4, "pass"), (23, 4, "restart"),
                              (3, 4, "restart")):
    template = list(flat)
    template[peak] = complex(31, 0)
    energy = sum(int(t.real) ** 2 + int(t.imag) ** 2 for t in template)
    factor = (240 * 962) // (energy - 962)
    got = sfd.check_template(template, energy, factor, spread)
    expect(f"check, peak on tap {peak}, L = {spread}", got == (verdict, peak), f"{got}")
    got = sfd.check_template(template, energy, factor + 1, spread)
    expect(f"check, peak on tap {peak}, FACTOR one above", got == ("abandon", peak), f"{got}")
template = list(flat)
template[9] = template[23] = complex(0, 40)
energy = sum(int(t.real) ** 2 + int(t.imag) ** 2 for t in template)
expect("check takes the lowest strongest tap", sfd.check_template(template, energy, 8, 4)[1] == 9,
       f"{sfd.check_template(template, energy, 8, 4)}")

# The pair is the strongest sum of two adjacent tap powers, taps 0 and 31 pair only inwards,
# and t_p is the stronger tap of the pair, the lower one on a tie
def pair_case(powers):
    template = [complex(math.isqrt(p), 0) for p in powers]
    energy = sum(int(t.real) ** 2 for t in template)
    return template, energy


template, energy = pair_case([0] * 14 + [900, 900] + [0] * 15 + [0])
pair = 1800
expect("pair on the line passes", sfd.check_template(template, energy + 30, 240 * pair // 30, 4)[0]
       == "pass", f"{sfd.check_template(template, energy + 30, 240 * pair // 30, 4)}")
expect("pair above the line abandons",
       sfd.check_template(template, energy + 30, 240 * pair // 30 + 1, 4)[0] == "abandon", "")
template, energy = pair_case([400] + [0] * 30 + [400])
expect("taps 0 and 31 form no pair", sfd.check_template(template, energy, 241, 4)[0] == "abandon",
       f"{sfd.check_template(template, energy, 241, 4)}")
expect("a single tap pairs with a zero neighbour",
       sfd.check_template(template, energy, 240, 4)[0] != "abandon", "")
template, energy = pair_case([0] * 10 + [100] + [0] * 5 + [400, 0] + [0] * 4 + [300, 300] + [0] * 8)
got = sfd.check_template(template, energy, 60, 4)
expect("t_p on the lower tap of an even strongest pair, not the strongest tap", got == ("pass", 22),
       f"{got}")
template, energy = pair_case([0] * 16 + [400, 0] + [0] * 4 + [250, 350] + [0] * 8)
got = sfd.check_template(template, energy, 60, 4)
expect("t_p on the upper tap of the strongest pair when it is the stronger",
       got == ("restart", 23), f"{got}")

# Genuine templates of multipath channels, noise-free, pass at the default factor wherever the
# strongest path lies between two taps, where the strongest tap alone failed at 104 (three paths
# of 0.6, 1.0 and 0.5 at 0, 8.599 and 15.241 samples, and two more channels). The template is
# rounded to integers of about 12 bits as the unit holds it.
CHANNELS = [
    [(0.6, 0.0, 0.96), (1.0, 8.599, 5.95), (0.5, 15.241, 5.70)],
    [(0.5, 0.0, 2.10), (1.0, 4.300, 0.40), (0.45, 9.700, 4.00), (0.4, 14.100, 1.30)],
    [(1.0, 0.0, 0.00), (0.9, 2.100, 3.00)],
]
factor = sfd.det_fields(0)[0]
single_failed = 0
for number, channel in enumerate(CHANNELS):
    strongest = max(range(len(channel)), key=lambda p: channel[p][0])
    for step in range(20):
        fraction = step / 20
        base = 16 + fraction - channel[strongest][1]
        template = [sum(g * cmath.exp(1j * phase) * float(pulse.pulse(k - base - d))
                        for g, d, phase in channel) for k in range(32)]
        template = [complex(round(2048 * t.real), round(2048 * t.imag)) for t in template]
        powers = [int(t.real) ** 2 + int(t.imag) ** 2 for t in template]
        energy = sum(powers)
        got = sfd.check_template(template, energy, factor, 2)
        expect(f"multipath channel {number}, strongest at fraction {fraction:.2f}: path found",
               got[0] != "abandon", f"{got}")
        top = max(powers)
        single_failed += 248 * top < 104 * (energy - top)
expect("the strongest tap alone at FACTOR 104 fails some of these templates", single_failed >= 3,
       f"{single_failed}, so the test sees nothing")

# Noise templates: the sum of 7 windows of complex Gaussian taps finds a path at the default
# factor about as often as the strongest tap did at 104 on the same draws
generator = random.Random("det-pair-noise")
found = {"pair": 0, "single": 0}
DRAWS = 4000
for _ in range(DRAWS):
    template = [complex(sum(generator.gauss(0, 64) for _ in range(7)),
                        sum(generator.gauss(0, 64) for _ in range(7))) for _ in range(32)]
    template = [complex(round(t.real), round(t.imag)) for t in template]
    powers = [int(t.real) ** 2 + int(t.imag) ** 2 for t in template]
    energy = sum(powers)
    found["pair"] += sfd.check_template(template, energy, factor, 2)[0] != "abandon"
    top = max(powers)
    found["single"] += 248 * top >= 104 * (energy - top)
expect("noise templates finding a path with the pair",
       0 < found["single"] and found["pair"] <= found["single"] + 2,
       f"{found['pair']} of {DRAWS}, strongest tap at 104: {found['single']}")

# first-window lead against the float drift of the NCO_INIT offset over (M + 7) N / 16 + 12 cycles
for ppm in (-480.0, -430.0, -250.0, -50.0, 0.0, 35.0, 430.0, 480.0):
    rate = cfo.drift_rate(cfo.ppm_fixed(cfo.word_for_ppm(ppm)))
    for symbol in (62, 124, 254, 508):
        for acq_m in (4, 8, 16):
            drift = -ppm * 8e-6 * ((acq_m + 7) * symbol / 16 + 12)
            got = sfd.window_lead(rate, acq_m, symbol)
            expect(f"lead at {ppm} ppm, N = {symbol}, M = {acq_m}",
                   abs(got - drift) <= 0.5 + 1e-3 and abs(got) <= sfd.LEAD_MAX,
                   f"{got}, float drift {drift:.3f}")
expect("lead of NCO_INIT 0", sfd.window_lead(0, 16, 508) == 0, f"{sfd.window_lead(0, 16, 508)}")
expect("lead limit", sfd.window_lead(1 << 26, 16, 508) == sfd.LEAD_MAX,
       f"{sfd.window_lead(1 << 26, 16, 508)}")

# the tests of sections 6 and 7 wait for the check, an off-centre path re-centres once
shape = [round(4096 * v) for v in sfd.window_shape(0.3)]
moved = shape[6:] + [0] * 6
for det, windows, first_outcome in ((0x0000_0400, shape, None), (0x0000_0400, moved, "restart")):
    tracker = sfd.Tracker(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, [complex(v, 0) for v in shape],
                          det=det, symbol=124)
    outcome = None
    for u in range(4):
        outcome = tracker.step([complex(v, 0) for v in windows])
    expect(f"check after 4 symbols, {first_outcome or 'pass'}",
           outcome == (None if first_outcome is None else (first_outcome, 10)),
           f"{outcome}, events {tracker.events}")
tracker = sfd.Tracker(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, [complex(v, 0) for v in shape],
                      det=0x0000_0400, symbol=124, recentres=1)
for u in range(4):
    outcome = tracker.step([complex(v, 0) for v in moved])
expect("second off-centre path abandons", outcome == ("abandon", 10), f"{outcome}")
tracker = sfd.Tracker(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, [0j] * 32, det=0x0000_0400,
                      symbol=124)
generator = random.Random("det-noise")
for u in range(8):
    outcome = tracker.step([complex(generator.randint(-9, 9), generator.randint(-9, 9))
                            for _ in range(32)])
    if outcome is not None:
        break
expect("noise template finds no centred path in two looks", outcome is not None
       and outcome[0] in ("abandon", "restart"), f"{outcome}, looks {tracker.looks}")

# an empty template has no path, and the second look comes at 2 SYMS, or 3 at N = 62 and SYMS 1
zero = [0j] * 32
for det, symbol, looked in ((0x0000_0400, 124, [3, 7]), (0x0000_0100, 62, [0, 2]),
                            (0x0000_0100, 254, [0, 1]), (0x0000_2100, 124, [32])):
    tracker = sfd.Tracker(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, zero, det=det, symbol=symbol)
    for u in range(80):
        outcome = tracker.step(list(zero))
        if outcome is not None:
            break
    expect(f"empty template, DET_CFG {det:08x}, N = {symbol}: abandoned after the looks",
           outcome == ("abandon", 0) and [look[0] for look in tracker.looks] == looked
           and tracker.check[2] == looked[-1], f"{outcome}, looks {tracker.looks}")

# a template that grows a path between the looks passes on the second one
for symbol, windows, verdict in ((124, 4, ("pass", 16, 7)), (62, 4, ("pass", 16, 7)),
                                 (124, 3, ("pass", 16, 7))):
    tracker = sfd.Tracker(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, zero, det=0x0000_0400,
                          symbol=symbol)
    gains = [0] * (8 - windows) + [1] * windows
    for u, gain in enumerate(gains):
        outcome = tracker.step([complex(gain * v, 0) for v in shape])
    expect(f"second look, N = {symbol}, path in the last {windows} windows",
           outcome is None and tracker.check == verdict and len(tracker.looks) == 2
           and tracker.tested_from == 8 + sfd.untested_after_check(symbol),
           f"{outcome}, looks {tracker.looks}, check {tracker.check}")

# no preamble end or commit is tested before the check has passed
outcome, tracker = integer_frame(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, preamble=3)
expect("no test before the check", tracker.check is not None and tracker.check[0] == "pass"
       and tracker.tested_from == tracker.check[2] + 1
       and all(u >= tracker.tested_from for u, kind in tracker.events
               if kind in ("freeze", "commit", "resume")), f"{outcome}, events {tracker.events}")

# ----------------------------------------------------------------------------
# Clean preamble without SFD never commits
# ----------------------------------------------------------------------------
generator = random.Random(0x5FD)
for table, count in TABLES:
    commits = 0
    for _ in range(60):
        outcome, tracker = sfd.frame_float(generator, table, count, sfd.TARGET_SFD_CFG, 12.0,
                                           preamble=200, sfd=False, tail=0,
                                           fraction=generator.uniform(0, 1),
                                           phase=generator.uniform(0, 6.283))
        commits += any(event == "commit" for _, event in tracker.events)
    expect(f"table {table:08x}: no commit on a clean preamble at 12 dB", commits == 0,
           f"{commits} of 60 frames")

# ----------------------------------------------------------------------------
# Frames lost at low ratio, soft against mismatch rule
# ----------------------------------------------------------------------------
# 400 frames of the example table per ratio, with the SFD on symbol 48 after
# the template start. A confirm at another symbol counts as lost.
lost = {}
for snr_db in (12.0, 9.0, 6.0):
    for config in (sfd.TARGET_SFD_CFG, HARD_ERRS2):
        count = 0
        for _ in range(400):
            outcome, _ = sfd.frame_float(generator, sfd.EXAMPLE_SFD8, 8, config, snr_db,
                                         fraction=generator.uniform(0, 1),
                                         phase=generator.uniform(0, 6.283))
            count += outcome != ("confirm", 48)
        lost[(snr_db, config)] = count
soft = sfd.TARGET_SFD_CFG
expect("soft rule at 12 dB", lost[(12.0, soft)] == 0, f"{lost[(12.0, soft)]} of 400 lost")
expect("soft rule at 9 dB", lost[(9.0, soft)] <= 2, f"{lost[(9.0, soft)]} of 400 lost")
expect("soft rule below the mismatch rule at 9 and 6 dB",
       lost[(9.0, soft)] < lost[(9.0, HARD_ERRS2)] and 4 * lost[(6.0, soft)] < lost[(6.0, HARD_ERRS2)],
       f"{lost}")
print("frames lost of 400 (ratio per symbol, SFD_CFG): "
      + ", ".join(f"{k[0]:.0f} dB {k[1]:08x}: {v}" for k, v in sorted(lost.items())))

# Slip boundary of the RMARKER: a SKIP at the marker's own sample and a SKIP one
# sample after an unmoved marker leave the same marker and differ only in the flag
marker = 548296
cases = [
    ("SKIP at the RMARKER sample", marker, -1, (marker - 1, True), True),
    ("SKIP one sample after", marker + 1, -1, (marker, False), False),
    ("SKIP one sample before", marker - 1, -1, (marker - 1, False), True),
    ("REPEAT at the RMARKER sample", marker, 1, (marker + 1, False), True),
    ("REPEAT one sample after", marker + 1, 1, (marker, False), False),
    ("REPEAT across the time wrap", sfd.SAMPLE_MOD - 1, 1, (2, False), True),
]
for name, sample, step, moved, inside in cases:
    start = 1 if name.endswith("wrap") else marker
    seen = sfd.marker_after_slip(start, False, sample, step)
    expect(f"slip rule, {name}: sfd_rmarker and sfd_rmarker_skip", seen == moved, f"{seen}")
    expect(f"slip rule, {name}: inside the RMARKER", sfd.slip_inside(sample, *seen) == inside,
           f"B {sfd.slip_boundary(*seen)}, slip at {sample}")
wrapped = sfd.marker_after_slip(0, False, 0, -1)
expect("slip rule: SKIP at sample 0 wraps the marker", wrapped == (sfd.SAMPLE_MOD - 1, True),
       f"{wrapped}")
expect("slip rule: the boundary of a wrapped marker", sfd.slip_boundary(*wrapped) == 0,
       f"{sfd.slip_boundary(*wrapped)}")

for line in failures:
    print(f"FAIL {line}")
print(f"test_sfd: {len(failures)} failures")
sys.exit(1 if failures else 0)
