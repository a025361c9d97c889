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
DEFAULT_FACTOR = 131
expect("DET_CFG defaults", sfd.det_fields(0) == (DEFAULT_FACTOR, 7), f"{sfd.det_fields(0)}")
expect("DET_CFG fields", sfd.det_fields(0x0000_0C90) == (0x90, 12), f"{sfd.det_fields(0xC90)}")
expect("DET_CFG SYMS limited to 64", sfd.det_fields(0x0000_FF01) == (1, 64),
       f"{sfd.det_fields(0xFF01)}")
expect("DET_CFG SYMS 1 acts as 2", sfd.det_fields(0x0000_0101) == (1, 2),
       f"{sfd.det_fields(0x0101)}")
expect("DET_CFG SYMS 2", sfd.det_fields(0x0000_0200) == (DEFAULT_FACTOR, 2),
       f"{sfd.det_fields(0x0200)}")
expect("windows untested after the check", [sfd.untested_after_check(n)
                                             for n in (62, 124, 254, 508)] == [1, 0, 0, 0],
       f"{[sfd.untested_after_check(n) for n in (62, 124, 254, 508)]}")
looks = [sfd.second_look_count(d, n) for d, n in ((2, 62), (2, 124), (2, 254), (6, 62),
                                                   (6, 254), (7, 62), (32, 508), (4, None))]
expect("template count at the second look", looks == [4, 4, 4, 12, 12, 14, 64, 8], f"{looks}")


def scatter(windows):
    """Sum over taps and pairs of windows of |w_u[t] - w_v[t]|^2, the noise of the rule."""
    total = 0
    for u in range(len(windows)):
        for v in range(u + 1, len(windows)):
            total += sum(int((a - b).real) ** 2 + int((a - b).imag) ** 2
                         for a, b in zip(windows[u], windows[v]))
    return total


def sums_of(windows):
    """T, E and Q of a list of integer windows."""
    template = [sum((w[t] for w in windows), 0j) for t in range(sfd.WINDOW_TAPS)]
    energy = sum(int(t.real) ** 2 + int(t.imag) ** 2 for t in template)
    squares = sum(int(v.real) ** 2 + int(v.imag) ** 2 for w in windows for v in w)
    return template, energy, squares


def pair_of(template):
    powers = [int(t.real) ** 2 + int(t.imag) ** 2 for t in template]
    return max(powers[t] + powers[t + 1] for t in range(len(powers) - 1))


def quiet_of(template):
    powers = [int(t.real) ** 2 + int(t.imag) ** 2 for t in template]
    return min(sum(powers[4 * g:4 * g + 4]) for g in range(8))


def noise_windows(generator, count, sigma):
    return [[complex(round(generator.gauss(0, sigma)), round(generator.gauss(0, sigma)))
             for _ in range(sfd.WINDOW_TAPS)] for _ in range(count)]


# V = n Q - E is the scatter of the windows, and a steady path leaves it unchanged
generator = random.Random("det-scatter")
noise = noise_windows(generator, 7, 40)
path = [complex(generator.randint(-3000, 3000), generator.randint(-3000, 3000))
        if t in (9, 16, 17, 25) else 0j for t in range(sfd.WINDOW_TAPS)]
with_path = [[a + b for a, b in zip(w, path)] for w in noise]
for name, windows in (("noise", noise), ("noise and a steady path", with_path)):
    _, energy, squares = sums_of(windows)
    expect(f"n Q - E of {name} is the scatter of the windows",
           7 * squares - energy == scatter(windows),
           f"{7 * squares - energy} against {scatter(windows)}")
expect("a steady path leaves the scatter as it is", scatter(with_path) == scatter(noise), "")


def figures(windows):
    """S, E and the two noise figures of a list of windows: 256 (n - 1) S against the pairwise
    scatter, and 240 S against E - S. A path is found at F when S > 0, 4 G <= S for the
    weakest aligned group G of four taps, and either left side reaches F times its right
    side."""
    template, energy, _ = sums_of(windows)
    pair = pair_of(template)
    return (pair, energy, (256 * (len(windows) - 1) * pair, scatter(windows)),
            (240 * pair, energy - pair))


def path_expected(windows, factor):
    pair, _, (left, right), (left_others, right_others) = figures(windows)
    quiet = quiet_of(sums_of(windows)[0])
    return pair > 0 and 4 * quiet <= pair and (left >= factor * right
                                                or left_others >= factor * right_others)


def line_case(peak, spread, seed, figure):
    """Windows of a path on one tap in noise, with the F that puts the given figure on or just
    above the line and the other figure below it. Steady paths on other taps hold the test
    against the other taps down, and a tap that alternates between windows and sums to zero
    holds the scatter down. Returns the windows and that F."""
    generator = random.Random(seed)
    noise = noise_windows(generator, 5, 30)
    far = [(peak + step) % sfd.WINDOW_TAPS for step in (6, 9, 12, 20, 23, 26)]
    signs = (1, -1, 1, -1, 0)
    for gain in range(20, 4000):
        windows = []
        for u, w in enumerate(noise):
            window = [v + (gain if t == peak else 0) for t, v in enumerate(w)]
            if figure == "scatter":
                window = [v + (round(0.5 * gain) if t in far else 0) for t, v in enumerate(window)]
            else:
                window = [v + (3000 * signs[u] if t == far[0] else 0)
                          for t, v in enumerate(window)]
            windows.append(window)
        pair, energy, scatter_figure, others_figure = figures(windows)
        used, other = (scatter_figure, others_figure) if figure == "scatter" \
            else (others_figure, scatter_figure)
        line = used[0] / used[1]
        if 200 <= line <= 250 and other[0] < 200 * other[1] \
                and 4 * quiet_of(sums_of(windows)[0]) <= pair:
            return windows, int(line)
    raise ValueError("no gain on the line")


# verdicts on the line of each figure, FACTOR one above it abandons
for figure in ("scatter", "others"):
    for peak, spread, verdict in ((16, 2, "pass"), (15, 2, "pass"), (14, 2, "restart"),
                                  (19, 2, "pass"), (20, 2, "restart"), (14, 4, "pass"),
                                  (13, 4, "restart"), (22, 4, "pass"), (23, 4, "restart"),
                                  (3, 4, "restart")):
        windows, factor = line_case(peak, spread, f"det-line-{peak}-{spread}-{figure}", figure)
        template, energy, squares = sums_of(windows)
        name = f"check on the {figure} line, peak on tap {peak}, L = {spread}"
        got = sfd.check_template(template, energy, squares, 5, factor, spread)
        expect(name, path_expected(windows, factor) and got == (verdict, peak), f"{got}")
        got = sfd.check_template(template, energy, squares, 5, factor + 1, spread)
        expect(f"{name}, FACTOR one above",
               got == ("abandon" if not path_expected(windows, factor + 1) else verdict, peak),
               f"{got}")


def pair_case(powers, scatter_value=512):
    """T of the given tap powers, with Q set for n = 2 and V = scatter_value, so a path is
    found when S >= F scatter_value / 256."""
    template = [complex(math.isqrt(p), 0) for p in powers]
    energy = sum(int(t.real) ** 2 for t in template)
    return template, energy, (energy + scatter_value) // 2


# The pair is the strongest sum of two adjacent tap powers, taps 0 and 31 pair only inwards,
# and t_p is the stronger tap of the pair, the lower one on a tie. Twelve lone taps of 400 hold
# the test against the other taps below F 128, a scatter of 10^9 holds the scatter test down.
lone = [400 if t % 2 == 0 else 0 for t in range(14)] + [900, 900] \
    + [0, 0, 0] + [400 if t % 2 == 0 else 0 for t in range(10)] + [0, 0, 0]
template, energy, squares = pair_case(lone)
expect("pair test setup", energy == 6600 and pair_of(template) == 1800, f"E {energy}")
expect("pair on the scatter line passes",
       sfd.check_template(template, energy, squares, 2, 255, 4)[0] == "pass",
       f"{sfd.check_template(template, energy, squares, 2, 255, 4)}")
template, energy, squares = pair_case(lone, 2 * 1800 + 2)
expect("pair one below the scatter line abandons",
       sfd.check_template(template, energy, squares, 2, 128, 4)[0] == "abandon", "")
expect("pair on the scatter line at FACTOR 127 passes",
       sfd.check_template(template, energy, squares, 2, 127, 4)[0] == "pass", "")
nine = [400, 0] * 4 + [0] * 6 + [900, 900] + [0, 0] + [400, 0] * 5 + [0] * 4
template, energy, squares = pair_case(nine, 10 ** 9)
expect("other-taps test setup", energy - pair_of(template) == 3600, f"E {energy}")
expect("pair on the other-taps line at FACTOR 120 passes",
       sfd.check_template(template, energy, squares, 2, 120, 4)[0] == "pass",
       f"{sfd.check_template(template, energy, squares, 2, 120, 4)}")
expect("pair one below the other-taps line abandons",
       sfd.check_template(template, energy, squares, 2, 121, 4)[0] == "abandon", "")
template, energy, squares = pair_case([400] + [0] * 30 + [400], 10 ** 9)
expect("taps 0 and 31 form no pair",
       sfd.check_template(template, energy, squares, 2, 241, 4)[0] == "abandon",
       f"{sfd.check_template(template, energy, squares, 2, 241, 4)}")
expect("a single tap pairs with a zero neighbour",
       sfd.check_template(template, energy, squares, 2, 240, 4)[0] != "abandon", "")
template, energy, squares = pair_case([0] * 32)
expect("an empty template finds no path",
       sfd.check_template(template, energy, energy // 2, 2, 1, 4)[0] == "abandon", "")
template, energy, squares = pair_case([0] * 10 + [100] + [0] * 5 + [400, 0] + [0] * 4
                                      + [300, 300] + [0] * 8)
got = sfd.check_template(template, energy, squares, 2, 60, 4)
expect("t_p on the lower tap of an even strongest pair, not the strongest tap", got == ("pass", 22),
       f"{got}")
template, energy, squares = pair_case([0] * 16 + [400, 0] + [0] * 4 + [250, 350] + [0] * 8)
got = sfd.check_template(template, energy, squares, 2, 60, 4)
expect("t_p on the upper tap of the strongest pair when it is the stronger",
       got == ("restart", 23), f"{got}")
template, energy, squares = pair_case([1] * 9 + [1600] + [1] * 13 + [1600] + [1] * 8)
expect("check takes the lowest strongest pair",
       sfd.check_template(template, energy, squares, 2, 8, 4)[1] == 9,
       f"{sfd.check_template(template, energy, squares, 2, 8, 4)}")

# Some aligned group of four taps must hold at most a quarter of the pair: on the line with
# 4 G = S, one unit more in the weakest group abandons
powers = [400] * 14 + [0, 900, 900, 0] + [400] * 4 + [0, 0] + [225, 100, 100, 25] + [400] * 4
template, energy, squares = pair_case(powers, 2)
expect("quiet group test setup", quiet_of(template) == 450 and pair_of(template) == 1800,
       f"G {quiet_of(template)}")
expect("pair of exactly four times the weakest group passes",
       sfd.check_template(template, energy, squares, 2, 1, 4)[0] == "pass",
       f"{sfd.check_template(template, energy, squares, 2, 1, 4)}")
powers[27] = 36
template, energy, squares = pair_case(powers, 2)
expect("weakest group above a quarter of the pair abandons",
       sfd.check_template(template, energy, squares, 2, 1, 4)[0] == "abandon",
       f"{sfd.check_template(template, energy, squares, 2, 1, 4)}")

# Seven comparable steady paths within 16 samples leave the pair less than a fifth of E, and
# the far groups quiet
generator = random.Random("det-seven-paths")
paths = {9: 0.9, 11: 0.85, 13: 0.95, 16: 1.0, 19: 0.9, 21: 0.8, 24: 0.9}
steady = [complex(2000 * paths.get(t, 0.0), 0) for t in range(sfd.WINDOW_TAPS)]
windows = [[v + complex(round(generator.gauss(0, 40)), round(generator.gauss(0, 40)))
            for v in steady] for _ in range(7)]
template, energy, squares = sums_of(windows)
pair = pair_of(template)
expect("seven-path template holds less than a fifth of E in its pair", 5 * pair < energy,
       f"S {pair}, E {energy}")
got = sfd.check_template(template, energy, squares, 7, 131, 2)
expect("seven-path template with quiet far groups passes", got[0] == "pass", f"{got}")

# Steady code sidelobes spread over the window cancel in V, so they pass the noise test, but
# they fill every group of four taps
generator = random.Random("det-sidelobes")
floor = [complex(generator.randint(-20, 20), generator.randint(-20, 20)) for _ in range(32)]
windows = [[v + complex(generator.randint(-2, 2), generator.randint(-2, 2)) for v in floor]
           for _ in range(7)]
template, energy, squares = sums_of(windows)
pair = pair_of(template)
expect("sidelobe floor passes the noise test", 256 * 6 * pair >= 255 * (7 * squares - energy),
       f"S {pair}, V {7 * squares - energy}")
expect("sidelobe floor leaves no group of four taps at a quarter of the pair",
       4 * quiet_of(template) > pair, f"S {pair}, G {quiet_of(template)}")
expect("sidelobe floor finds no path",
       sfd.check_template(template, energy, squares, 7, 110, 2)[0] == "abandon",
       f"{sfd.check_template(template, energy, squares, 7, 110, 2)}")

# The tracker keeps Q through FIRST and ADD and looks with n, E and Q after the check window:
# at SYMS 4 the first look takes windows 0 to 3, the DIFF window before them left out
generator = random.Random("det-tracker")
previous = noise_windows(generator, 1, 3000)[0]
for seed in range(6):
    figure = "scatter" if seed < 3 else "others"
    windows, factor = line_case(16, 4, f"det-tracker-{seed}", figure)
    windows = windows[:4] + [[v + 7 * (t == 16) for t, v in enumerate(w)] for w in windows[4:]]
    template, energy, squares = sums_of(windows[:4])
    _, _, (left, right), (left_others, right_others) = figures(windows[:4])
    factor = max(1, min(255, max(left // max(right, 1), left_others // max(right_others, 1))))
    for det_factor in (factor, factor + 1):
        found_path = path_expected(windows[:4], det_factor)
        if det_factor > 255:
            continue
        tracker = sfd.Tracker(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, previous,
                              det=0x0400 | det_factor, symbol=124)
        for window in windows[:4]:
            tracker.step(window)
        expect(f"tracker look {seed} on the {figure} line, FACTOR {det_factor}: energy and "
               f"window powers",
               (tracker.taps, tracker.energy, tracker.windows) == (4, energy, squares),
               f"{(tracker.taps, tracker.energy, tracker.windows)} against {(4, energy, squares)}")
        verdict = tracker.looks[0][1] if tracker.looks else None
        expect(f"tracker look {seed} on the {figure} line, FACTOR {det_factor}: path found "
               f"{found_path}",
               tracker.looks and (verdict != "abandon") == found_path,
               f"looks {tracker.looks}")

# Comparable paths with the strongest between two taps: the check finds the path at the default
# factor on every fraction through the scatter, where the other taps alone at 131 fail. Seven
# windows of about 12 dB per symbol, the paths as (amplitude, delay, phase).
CHANNELS = [
    [(0.6, 0.0, 0.96), (1.0, 8.599, 5.95), (0.5, 15.241, 5.70)],
    [(0.796, 0.0, 1.30), (1.0, 5.607, 4.10), (0.846, 15.928, 2.60)],
    [(0.580, 0.0, 0.40), (0.852, 3.884, 2.90), (0.855, 6.385, 5.10), (1.0, 11.628, 1.70)],
    [(0.817, 0.0, 3.60), (0.720, 4.400, 0.20), (1.0, 7.203, 4.80), (0.651, 9.797, 2.20)],
]
factor = sfd.det_fields(0)[0]
generator = random.Random("det-comparable")
old_failed = 0
for number, channel in enumerate(CHANNELS):
    strongest = max(range(len(channel)), key=lambda p: channel[p][0])
    for step in range(10):
        fraction = step / 10
        base = 16 + fraction - channel[strongest][1]
        shape = [sum(g * cmath.exp(1j * phase) * float(pulse.pulse(k - base - d))
                     for g, d, phase in channel) for k in range(32)]
        windows = [[complex(round(256 * s.real + generator.gauss(0, 45)),
                            round(256 * s.imag + generator.gauss(0, 45))) for s in shape]
                   for _ in range(7)]
        template, energy, squares = sums_of(windows)
        got = sfd.check_template(template, energy, squares, 7, factor, 2)
        expect(f"comparable channel {number}, strongest at fraction {fraction:.1f}: path found",
               got[0] != "abandon", f"{got}")
        pair = pair_of(template)
        old_failed += 240 * pair < 131 * (energy - pair)
expect("the pair against the other taps at 131 fails some of these templates", old_failed >= 10,
       f"{old_failed} of 40, so the test sees nothing")

# A template of a short preamble at N = 62 that holds SFD symbols of polarity -1 and 0: they
# inflate the scatter (S 71,797, E 108,451, V 1,033,326 at n = 7), and the other taps find it
others = [complex(55, 5)] * 7 + [complex(54, 12)] + [complex(55, 6)] * 4
template = [0j] * 32
for t, value in zip((0, 2, 4, 6, 8, 10, 12, 20, 22, 24, 26, 28), others):
    template[t] = value
template[16] = complex(266, 4)
template[17] = complex(32, 1)
energy = sum(int(t.real) ** 2 + int(t.imag) ** 2 for t in template)
pair = pair_of(template)
squares = 163111
expect("SFD template setup", (pair, energy, 7 * squares - energy) == (71797, 108451, 1033326),
       f"S {pair}, E {energy}, V {7 * squares - energy}")
expect("SFD template fails the scatter at the default factor",
       256 * 6 * pair < factor * (7 * squares - energy), "")
got = sfd.check_template(template, energy, squares, 7, factor, 2)
expect("SFD template finds its path through the other taps", got == ("pass", 16), f"{got}")

# White noise templates of 7 windows find a path at FACTOR 104 in about 6e-3 of the looks and
# at the default in about 7e-4, nearly all through the other taps
found = {104: 0, factor: 0}
DRAWS = 4000
for _ in range(DRAWS):
    windows = noise_windows(generator, 7, 64)
    template, energy, squares = sums_of(windows)
    for f in found:
        found[f] += sfd.check_template(template, energy, squares, 7, f, 2)[0] != "abandon"
expect("white noise templates finding a path at 104", 10 <= found[104] <= 40,
       f"{found[104]} of {DRAWS}")
expect("white noise templates finding a path at the default factor",
       found[factor] <= 9 and found[factor] < found[104], f"{found[factor]} of {DRAWS}")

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

# an empty template has no path, the second look comes at 2 SYMS, and SYMS 1 acts as 2
zero = [0j] * 32
for det, symbol, looked in ((0x0000_0400, 124, [3, 7]), (0x0000_0100, 62, [1, 3]),
                            (0x0000_0100, 254, [1, 3]), (0x0000_0200, 508, [1, 3]),
                            (0x0000_2100, 124, [32])):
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
