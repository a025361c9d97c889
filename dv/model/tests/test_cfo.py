#!/usr/bin/env python3
# ============================================================================
# test_cfo.py : offset tracker model against floating point
# ============================================================================

import cmath
import decimal
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import cfo, ranging  # noqa: E402

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


# ----------------------------------------------------------------------------
# CORDIC angle within one LSB of atan2, every quadrant and magnitude
# ----------------------------------------------------------------------------
generator = random.Random(0x5EED)
worst = 0.0
for _ in range(20000):
    magnitude = 2 ** generator.uniform(16, 26)
    phase = generator.uniform(-math.pi, math.pi)
    x = int(magnitude * math.cos(phase))
    y = int(magnitude * math.sin(phase))
    exact = cfo.angle_float(x, y)
    seen = cfo.cordic_angle(x, y)
    error = (seen - exact + 32768) % 65536 - 32768
    worst = max(worst, abs(error))
expect("CORDIC angle", worst <= 1.5, f"worst error {worst:.2f} LSB")

# ----------------------------------------------------------------------------
# Coarse word recovers the offset from noise-free DIFF products
# ----------------------------------------------------------------------------
for symbol in cfo.MODES:
    for ppm in (-40.0, -17.3, 0.0, 9.9, 40.0):
        advance = ppm * 1e-6 * cfo.CARRIER_RATIO * symbol
        diff = 4 * 3_000_000 * cmath.exp(2j * math.pi * advance)
        word = cfo.coarse_word(0, int(diff.real), int(diff.imag), symbol)
        estimate = cfo.ppm_float(word)
        expect(f"coarse word N={symbol} at {ppm} ppm", abs(estimate - ppm) < 0.05,
               f"{estimate:.4f} ppm")

# ----------------------------------------------------------------------------
# Coarse sum: truncated projections, the K/2 term and the magnitude floor
# ----------------------------------------------------------------------------
# Projections of about 10 LSB, truncated by 8 bits as nvu_sfd gives them, at a
# fixed angle. The mean angle error of the rule is near zero, and without the
# K/2 term it is biased.
generator = random.Random("coarse-truncation")
for symbol in (62, 124):
    count = cfo.coarse_symbols(symbol)
    advance = 0.07
    kept = plain = 0.0
    for _ in range(400):
        total_i = total_q = 0
        for _ in range(count):
            value = 2560 * cmath.exp(2j * math.pi * advance)
            total_i += int(math.floor(value.real + generator.uniform(-400, 400))) >> 8
            total_q += int(math.floor(value.imag + generator.uniform(-400, 400))) >> 8
        word = cfo.coarse_word(0, total_i, total_q, symbol)
        kept += cfo.signed(word, 24) / cfo.MODES[symbol][0] * 65536 / 65536 - advance
        plain += cfo.cordic_angle(total_i, total_q) / 65536 - advance
    kept /= 400
    plain /= 400
    expect(f"coarse mean angle with the K/2 term at N={symbol}", abs(kept) < 0.001,
           f"{kept:.5f} turn")
    expect(f"truncation bias without it at N={symbol}", abs(plain) > 0.004,
           f"{plain:.5f} turn, so the test sees nothing")

# Sums on either side of the floor, judged by the CORDIC magnitude of the corrected sum
for symbol in cfo.MODES:
    count = cfo.coarse_symbols(symbol)
    floor = cfo.COARSE_MIN * count
    for size in range(2, 8 * count):
        x, y = size, size // 2
        magnitude = cfo.cordic(x, y)[1]
        word = cfo.coarse_word(1234, x - count // 2, y - count // 2, symbol)
        expected = 1234 if magnitude < floor else (1234 + ((cfo.cordic_angle(x, y)
                                                           * cfo.MODES[symbol][0]) >> 16))
        expect(f"floor at N={symbol}, sum ({x}, {y}), magnitude {magnitude}", word == expected,
               f"{word} against {expected}")
    expect(f"floor reached at N={symbol}", cfo.cordic(8 * count, 4 * count)[1] >= floor,
           "never, so the test sees nothing")

# ----------------------------------------------------------------------------
# Wide first updates of the 31-chip modes
# ----------------------------------------------------------------------------
for symbol in cfo.MODES:
    wide = cfo.MODES[symbol][4]
    loop = cfo.Loop(1000, wide=wide)
    narrow = cfo.Loop(1000)
    steps = []
    for angle in (800, -600, 400, -200, 100):
        error = (angle * cfo.MODES[symbol][1]) >> 16
        before = loop.integral
        loop.update(angle, cfo.MODES[symbol][1])
        narrow.update(angle, cfo.MODES[symbol][1])
        steps.append((error, loop.integral - before))
    if wide:
        expect(f"first update at full gain at N={symbol}", steps[0][1] == steps[0][0],
               f"{steps[0]}")
        expect(f"updates 1 to 3 with si = 2 at N={symbol}",
               all(step == cfo.round_shift(error, 2) for error, step in steps[1:4]), f"{steps}")
        expect(f"update 4 back on gear 0 at N={symbol}",
               steps[4][1] == cfo.round_shift(steps[4][0], 3), f"{steps[4]}")
    else:
        expect(f"no wide updates at N={symbol}", loop.integral == narrow.integral,
               f"{loop.integral} against {narrow.integral}")

# ----------------------------------------------------------------------------
# Gear ladder of the blocks and STS partial sums over the CFO_CFG field
# ----------------------------------------------------------------------------
# Gear 0 (k below 8) takes sp 1 and si 3, and gear g = floor(log2 k) - 2 from
# k = 8 on takes sp = min(1 + g, SP_LAST) and si = min(3 + 2 g, SI_LAST), with
# SI_LAST = KI and SP_LAST = min(KP, KI - 2), KP 1 acting as 2 and KI 1 to 3
# as 4. The 31-chip modes replace the first four updates of gear 0 with their
# wide shifts. Each update is judged by its integral step and by the
# proportional term of W beside F.
def expected_shifts(k, kp, ki, wide):
    if wide and k < 4:
        return (0, 0) if k == 0 else (1, 2)
    gear = 0 if k < 8 else min(int(math.log2(k)) - 2, 12)
    last_i = max(ki, 4)
    last_p = min(max(kp, 2), last_i - 2)
    return min(1 + gear, last_p), min(3 + 2 * gear, last_i)


ANGLES = (5000, -3100, 2200, -1700, 1300, -900, 700, -500, 411, -333, 257, -199, 151, -97, 75, -53,
          3001, -2999, 1025, -1023)


def ladder_errors(symbol, source, kp, ki, count):
    """Updates of one source whose shifts differ from the ladder, over count updates."""
    wide = cfo.MODES[symbol][4]
    loop = cfo.Loop(1000, kp=kp, ki=ki, wide=wide)
    norm = cfo.MODES[symbol][1] if source == "block" else cfo.STS_NORM
    if source == "sts":
        loop.sts(3_000_000, 0)
    wrong = []
    for k in range(count):
        angle = ANGLES[k % len(ANGLES)]
        error = (angle * norm) >> 16
        before = loop.integral
        if source == "block":
            word = loop.update(angle, norm)
        else:
            value = cmath.exp(2j * math.pi * angle / 65536) * 3_000_000
            word = loop.sts(int(value.real), int(value.imag))
            error = (cfo.cordic_angle(int(value.real), int(value.imag)) * norm) >> 16
        shift_p, shift_i = expected_shifts(k, kp, ki, wide)
        step = loop.integral - before
        term = cfo.signed(word - loop.frequency, 24)
        if (step, term) != (cfo.round_shift(error, shift_i), cfo.round_shift(error, shift_p)):
            wrong.append(f"{source} KP {kp} KI {ki} k {k}: step {step}, term {term} "
                         f"for f = {error}, sp {shift_p}, si {shift_i}")
    return wrong


# gears 0 to 4 of every field value pair at every N
FIELD_PAIRS = [(kp, ki) for kp in range(1, 16) for ki in range(1, 16)]
for symbol in cfo.MODES:
    wrong = []
    for kp, ki in FIELD_PAIRS:
        for source in ("block", "sts"):
            wrong += ladder_errors(symbol, source, kp, ki, 70)
    expect(f"gears 0 to 4 of every KP and KI field value at N={symbol}", not wrong,
           f"{len(wrong)} updates, first {wrong[:2]}")

# the whole ladder up to the held count of 16384, where sp reaches 13
for kp, ki in ((15, 15), (13, 15), (9, 15), (15, 10), (2, 4), (3, 7), (1, 1)):
    for symbol, source in ((508, "block"), (62, "block"), (254, "sts")):
        wrong = ladder_errors(symbol, source, kp, ki, 16400)
        expect(f"gear ladder to k = 16400 at KP {kp}, KI {ki}, N={symbol}, {source}", not wrong,
               f"{len(wrong)} updates, first {wrong[:2]}")

# the top of the ladder differs from sp = KP, si = KI in the 90 legal pairs with KI < KP + 2
changed = sum(1 for kp in range(2, 16) for ki in range(4, 16) if cfo.last_shifts(kp, ki) != (kp, ki))
expect("legal pairs whose last shifts are not sp = KP, si = KI", changed == 90, f"{changed}")

# ----------------------------------------------------------------------------
# Data phase errors at the fixed data shifts, counted towards k
# ----------------------------------------------------------------------------
# Every legal KP and KI, the field maxima included, leaves the data updates on
# sp = 3 and si = 7, while the blocks climb the gear ladder towards KP and KI.
GAINS = [(cfo.KP_DEFAULT, cfo.KI_DEFAULT), (2, 4), (2, 5), (2, 6), (3, 5), (4, 8), (5, 9),
         (6, 12), (15, 15)]
for symbol in cfo.MODES:
    for kp, ki in GAINS:
        loop = cfo.Loop(1000, kp=kp, ki=ki, wide=cfo.MODES[symbol][4])
        steps = []
        for angle in (900, -700, 500, -300, 200, -100, 60, -40):
            error = (angle * cfo.DATA_NORM) >> 16
            before = loop.integral
            word = loop.data(angle)
            steps.append((error, loop.integral - before, word - 1000 - loop.integral))
        where = f"N={symbol}, KP {kp}, KI {ki}"
        expect(f"data updates with si = 7 from k = 0 at {where}",
               all(step == cfo.round_shift(error, cfo.DATA_SHIFT_I) for error, step, _ in steps),
               f"{steps}")
        expect(f"data updates with sp = 3 from k = 0 at {where}",
               all(term == cfo.round_shift(error, cfo.DATA_SHIFT_P) for error, _, term in steps),
               f"{steps}")
        expect(f"data updates counted at {where}", loop.updates == 8, f"{loop.updates}")
        error = (3000 * cfo.MODES[symbol][1]) >> 16
        before = loop.integral
        loop.update(3000, cfo.MODES[symbol][1])
        expect(f"block after eight data updates on gear 1 at {where}",
               loop.integral - before == cfo.round_shift(error, min(5, ki)),
               f"{loop.integral - before} for f = {error}")
        for _ in range(8):
            loop.update(0, cfo.MODES[symbol][1])
        before = loop.integral
        word = loop.update(3000, cfo.MODES[symbol][1])
        expect(f"block of gear 2 with si = min(7, KI) at {where}",
               loop.integral - before == cfo.round_shift(error, min(7, ki)),
               f"{loop.integral - before} for f = {error}")
        expect(f"block of gear 2 with sp = min(3, KP, KI - 2) at {where}",
               cfo.signed(word - loop.frequency, 24) == cfo.round_shift(error, min(3, kp, ki - 2)),
               f"{cfo.signed(word - loop.frequency, 24)} for f = {error}")
expect("data shifts equal the defaults", (cfo.DATA_SHIFT_P, cfo.DATA_SHIFT_I)
       == (cfo.KP_DEFAULT, cfo.KI_DEFAULT), f"{cfo.DATA_SHIFT_P} {cfo.DATA_SHIFT_I}")

# The data phase of a block reaches the loop about six updates after the word that turned it,
# and each 512-sample block advances it by 2 (T - W) in 2^-16 turn. From 2 ppm at k = 1 the
# data shifts pull it in within a quarter turn at every KP and KI, past which the BPSK decisions
# of the data slip by half a turn. The gears of the blocks, fed the same errors, run away, and so
# do data updates that take sp = KP and si = KI at legal values other than the defaults.
DATA_DELAY = 6
DATA_UPDATES = 200
QUARTER_TURN = 16384


def data_loop(symbol, ppm, rule, kp=cfo.KP_DEFAULT, ki=cfo.KI_DEFAULT):
    true_word = cfo.word_for_ppm(-7.0)
    loop = cfo.Loop((true_word + cfo.word_for_ppm(ppm)) % cfo.NCO_MOD, kp=kp, ki=ki,
                    wide=cfo.MODES[symbol][4])

    # one block first, so the data start at k = 1
    loop.update(0, cfo.MODES[symbol][1])
    words = [loop.word]
    phase = 0
    peak = 0
    for _ in range(DATA_UPDATES):
        turned = words[max(len(words) - 1 - DATA_DELAY, 0)]
        phase += 2 * cfo.signed(true_word - turned, 24)
        peak = max(peak, abs(phase))
        angle = (phase + QUARTER_TURN) % (2 * QUARTER_TURN) - QUARTER_TURN
        if rule == "data":
            words.append(loop.data(angle))
        elif rule == "gains":
            words.append(loop.update(angle, cfo.DATA_NORM, shifts=(kp, ki)))
        else:
            words.append(loop.update(angle, cfo.DATA_NORM))
    return peak, phase, cfo.signed(loop.frequency - true_word, 24)


for symbol in cfo.MODES:
    for ppm in (2.0, -2.0):
        for kp, ki in GAINS:
            where = f"N={symbol}, {ppm:+} ppm, KP {kp}, KI {ki}"
            peak, phase, error = data_loop(symbol, ppm, "data", kp, ki)
            expect(f"delayed data phase within a quarter turn at {where}",
                   peak < QUARTER_TURN, f"peak {peak}")
            expect(f"delayed data loop settled at {where}",
                   abs(phase) < 128 and abs(error) <= 8, f"phase {phase}, F off by {error} LSB")
        peak, phase, error = data_loop(symbol, ppm, "gears")
        expect(f"delayed data phase past a quarter turn on the block gears at N={symbol}, "
               f"{ppm:+} ppm", peak >= QUARTER_TURN, f"peak {peak}, so the test sees nothing")
        for kp, ki in ((2, 4), (2, 5), (2, 6), (3, 5), (6, 12), (15, 15)):
            peak, phase, error = data_loop(symbol, ppm, "gains", kp, ki)
            expect(f"delayed data phase past a quarter turn at sp = KP {kp}, si = KI {ki}, "
                   f"N={symbol}, {ppm:+} ppm", peak >= QUARTER_TURN,
                   f"peak {peak}, so the test sees nothing")

# ----------------------------------------------------------------------------
# Fit load: rounded word, and I against the coarse word
# ----------------------------------------------------------------------------
for quotient, expected in ((127, 1000), (128, 1001), (-128, 1000), (-129, 999), (-256 * 1000, 0),
                           (-256 * 1001, cfo.NCO_MOD - 1)):
    seen = cfo.fit_word(1000, quotient)
    expect(f"fit word for q = {quotient}", seen == expected, f"{seen} against {expected}")
loop = cfo.Loop(cfo.word_for_ppm(12.0))
for angle in (3000, 2500, -400):
    loop.update(angle, cfo.MODES[124][1])
gears = loop.updates
word = loop.load_fit(cfo.word_for_ppm(-30.0), -256 * 40)
expect("fit load sets F and W", word == loop.frequency == cfo.word_for_ppm(-30.0) - 40,
       f"{word} {loop.frequency}")
expect("fit load sets I to F - Wc",
       loop.integral == cfo.signed(cfo.word_for_ppm(-30.0) - 40 - cfo.word_for_ppm(12.0), 24),
       f"{loop.integral}")
expect("fit load keeps the gear count", loop.updates == gears, f"{loop.updates}")
loop.update(0, cfo.MODES[124][1])
expect("update after the fit load starts from it", loop.frequency == word, f"{loop.frequency}")

# ----------------------------------------------------------------------------
# Loop pulls a residual error to zero; the block angle is the carrier phase
# against the template, which integrates the frequency error
# ----------------------------------------------------------------------------
for symbol in cfo.MODES:
    true_word = cfo.word_for_ppm(23.7)
    loop = cfo.Loop(cfo.word_for_ppm(23.2))
    blocks = cfo.MODES[symbol][2]
    phase = 0.0
    for _ in range(1000):
        phase += cfo.signed(true_word - loop.word, 24) / cfo.NCO_MOD * symbol * blocks
        value = cmath.exp(2j * math.pi * phase) * 2_000_000
        loop.block([(int(value.real), int(value.imag))] + [(1, 0)] * (blocks - 1), symbol)
    residual = cfo.ppm_float(loop.word) - 23.7
    expect(f"loop N={symbol}", abs(residual) < 0.01, f"residual {residual:.4f} ppm")
    offset_lsb = cfo.signed(loop.word - loop.frequency, 24)
    # the rounded integral shift leaves a dead zone of |f| < 64 in the last gear
    expect(f"F beside W at N={symbol}", abs(offset_lsb) <= 8, f"{offset_lsb} LSB")

# ----------------------------------------------------------------------------
# STS partial sums pull the loop from their first value's phase
# ----------------------------------------------------------------------------
true_word = cfo.word_for_ppm(-12.0)
loop = cfo.Loop(cfo.word_for_ppm(-11.8))
phase = 0.3
for _ in range(400):
    value = cmath.exp(2j * math.pi * phase) * 3_000_000
    loop.sts(int(value.real), int(value.imag))
    phase += cfo.signed(true_word - loop.word, 24) / cfo.NCO_MOD * 1024
residual = cfo.ppm_float(loop.word) + 12.0
expect("loop on STS partial sums", abs(residual) < 0.01, f"residual {residual:.4f} ppm")

# ----------------------------------------------------------------------------
# ppm scale and drift rate
# ----------------------------------------------------------------------------
for ppm in (-40.0, -1.0, 0.5, 40.0):
    word = cfo.word_for_ppm(ppm)
    fixed = cfo.ppm_fixed(word) / 65536.0
    expect(f"ppm of the word for {ppm}", abs(fixed - ppm) < 0.01, f"{fixed:.4f}")
    rate = cfo.drift_rate(cfo.ppm_fixed(word))
    samples_per_cycle = -rate / 2.0 ** 20 / 128.0
    expect(f"drift rate at {ppm}", abs(samples_per_cycle - 8 * ppm * 1e-6) < 1e-8,
           f"{samples_per_cycle:.3e} samples per cycle")

# ----------------------------------------------------------------------------
# Slips, spacing and the sawtooth at 40 ppm
# ----------------------------------------------------------------------------
drift = cfo.Drift()
rate = cfo.drift_rate(cfo.ppm_fixed(cfo.word_for_ppm(40.0)))
slips = []
for cycle in range(40000):
    slip = drift.step(rate)
    if slip:
        slips.append((cycle, slip))
expected = math.floor(40e-6 * 8 * 40000 + 0.5)
expect("slip count at 40 ppm", abs(len(slips) - expected) <= 1, f"{len(slips)} of {expected}")
expect("slip direction at +40 ppm is SKIP", all(s == -1 for _, s in slips), str(slips[:3]))
spacing = min((b[0] - a[0] for a, b in zip(slips, slips[1:])), default=1 << 30)
expect("slip spacing", spacing >= cfo.SLIP_MIN_CYCLES, f"{spacing}")
bound = 64 * 16 + (abs(rate) >> 16) + 1
expect("residual within half a sample of the middle",
       all(abs(v) <= bound for v in drift.history), f"{max(abs(v) for v in drift.history)}")

# ----------------------------------------------------------------------------
# Hysteresis against a dithering word
# ----------------------------------------------------------------------------
# The word swings by +-2 ppm around +0.3 ppm every 64 cycles, and R starts at
# the threshold that the drift crosses. Without the margin the first swing the
# other way after that slip gives a slip back.
margin_lead = cfo.SLIP_MARGIN << 21
for margin in (cfo.SLIP_MARGIN, 0):
    drift = cfo.Drift(margin=margin)
    drift.residual = -cfo.HALF_SAMPLE + (1 << 16)
    slips = []
    for cycle in range(200000):
        ppm = 0.3 + (2.0 if (cycle // 64) % 2 else -2.0)
        slip = drift.step(cfo.drift_rate(cfo.ppm_fixed(cfo.word_for_ppm(ppm))))
        if slip:
            slips.append((cycle, slip))
    pairs = sum(1 for a, b in zip(slips, slips[1:]) if a[1] != b[1])
    if margin:
        expect("no slip pair with the margin", pairs == 0, f"{pairs} pairs in {slips[:6]}")
    else:
        expect("slip pairs without the margin", pairs > 0, "none, so the test sees nothing")

# The opposite threshold moves out by the margin and comes back once R is inside the band
drift = cfo.Drift()
drift.residual = cfo.HALF_SAMPLE
expect("REPEAT at the band edge", drift.step(0) == 1, "no slip")
expect("SKIP threshold out by the margin", not drift.armed_early, "armed")
drift.hold = 0
drift.residual = -cfo.HALF_SAMPLE - (margin_lead >> 1) + (1 << 16)
expect("no SKIP inside the margin", drift.step(0) == 0, "slip")
drift.residual = -cfo.HALF_SAMPLE - (margin_lead >> 1)
expect("SKIP past the margin", drift.step(0) == -1, "no slip")
drift = cfo.Drift()
drift.residual = cfo.HALF_SAMPLE
drift.step(0)
drift.hold = 0
drift.residual = -cfo.HALF_SAMPLE + (margin_lead >> 1)
drift.step(0)
expect("re-armed once back inside by the margin", drift.armed_early, "not armed")
drift.residual = -cfo.HALF_SAMPLE
expect("SKIP at the band edge after re-arming", drift.step(0) == -1, "no slip")

# The middle of the range is the reference
drift = cfo.Drift()
drift.reference(-400, 1200)
drift.residual = (400 << 16) + cfo.HALF_SAMPLE - (1 << 16)
expect("no slip inside the band around the middle", drift.step(0) == 0, "slip")
drift.residual = (400 << 16) + cfo.HALF_SAMPLE
expect("slip at half a sample from the middle", drift.step(0) == 1, "no slip")

# ----------------------------------------------------------------------------
# Weights of the last symbols
# ----------------------------------------------------------------------------
symbols = [(16 * 5 * 64, 64), (16 * 4 * 64, 64), (16 * 3 * 64, 64)]
total = sum(t for t, _ in symbols) + 16 * 2 * 64 * 10
count = 64 * 13
weighted = cfo.weighted_sums(total, count, symbols, 0b001, 0b010)
expect("element -1 and 0 removed with their weights",
       weighted == (total - 2 * symbols[0][0] - symbols[1][0], count - 192), f"{weighted}")
expect("no marks, no change", cfo.weighted_sums(total, count, symbols, 0, 0) == (total, count),
       "changed")

# ----------------------------------------------------------------------------
# Mean rules
# ----------------------------------------------------------------------------
values = [int(16 * (-40 + 80 * k / 999)) for k in range(1000)]
mean = cfo.residual_mean(sum(values), len(values))
expect("mean residual", abs(mean - sum(values) / len(values) / 16) <= 0.5, f"{mean}")
expect("mean of nothing", cfo.residual_mean(0, 0) == 0, "not zero")
expect("negative mean rounds half away", cfo.residual_mean(-24, 1) == -2, f"{cfo.residual_mean(-24, 1)}")
expect("mean saturates", cfo.residual_mean(16 * 40000, 1) == cfo.MEAN_MAX, "no saturation")
expect("empty weighted set", cfo.residual_mean(100, -3) == 0, "not zero")

# ----------------------------------------------------------------------------
# Smear width against a decimal square root
# ----------------------------------------------------------------------------
def set_sums(values, weights=None):
    weights = [1] * len(values) if weights is None else weights
    return (sum(weights), sum(w * v for w, v in zip(weights, values)),
            sum(w * v * v for w, v in zip(weights, values)))


def width_decimal(count, total, squares):
    """floor(sqrt(12 V) / (16 n) + 1/2) at 60 digits, limited to 255."""
    if count <= 0 or count * squares - total * total <= 0:
        return 0
    with decimal.localcontext() as context:
        context.prec = 60
        variance = decimal.Decimal(count * squares - total * total)
        value = (12 * variance).sqrt() / (16 * count) + decimal.Decimal("0.5")
        return min(255, int(value.to_integral_value(rounding=decimal.ROUND_FLOOR)))


generator = random.Random(0xB0C5)
mismatches = []
for trial in range(4000):
    size = generator.randrange(1, 400)
    spread = generator.choice((1, 40, 800, 2048, 6000))
    centre = generator.randrange(-20000, 20000)
    values = [centre + generator.randrange(-spread, spread + 1) for _ in range(size)]
    weights = [generator.choice((1, 1, 1, 1, 0, -1)) for _ in range(size)]
    sums = set_sums(values, weights)
    if cfo.smear_width(*sums) != width_decimal(*sums):
        mismatches.append((trial, sums, cfo.smear_width(*sums), width_decimal(*sums)))
expect("smear width on random weighted sets", not mismatches, f"{mismatches[:3]}")

# A residual that drifts evenly over r gives about r
values = [int(16 * (-40 + 80 * k / 999)) for k in range(1000)]
expect("width of an even drift", cfo.smear_width(*set_sums(values)) == 80,
       f"{cfo.smear_width(*set_sums(values))}")
values = [16 * 300 * k // 999 for k in range(1000)]
expect("width saturates", cfo.smear_width(*set_sums(values)) == 255,
       f"{cfo.smear_width(*set_sums(values))}")

# Two equal groups at +-d have variance d^2, so the width is sqrt(12) d
values = [-16 * 20] * 50 + [16 * 20] * 50
expect("width of two groups", cfo.smear_width(*set_sums(values)) == round(math.sqrt(12) * 20),
       f"{cfo.smear_width(*set_sums(values))}")

# n = 3, S = 0, Q = 16 puts sqrt(12 V) / (16 n) at exactly 1/2, Q = 15 just below it
expect("width rounds a half up", cfo.smear_width(3, 0, 16) == 1, f"{cfo.smear_width(3, 0, 16)}")
expect("width below a half", cfo.smear_width(3, 0, 15) == 0, f"{cfo.smear_width(3, 0, 15)}")
expect("constant residual", cfo.smear_width(*set_sums([777] * 300)) == 0, "not zero")
expect("no weight left", cfo.smear_width(0, 5, 25) == 0 and cfo.smear_width(-8, 5, 25) == 0,
       "not zero")
expect("negative square sum", cfo.smear_width(4, 0, -16) == 0, "not zero")

# The weighted set: an SFD symbol of weight -1 at the end narrows the width
values = [k for k in range(16 * 100)]
plain = cfo.smear_width(*set_sums(values))
weighted = cfo.smear_width(*set_sums(values, [1] * 1500 + [-1] * 100))
expect("weight -1 at the end narrows the width", weighted < plain, f"{weighted} {plain}")

# ----------------------------------------------------------------------------
# Drift terms against the float drift at the true offset
# ----------------------------------------------------------------------------
# A frame of N = 508 at a steady word: R from the drift model with its slips,
# 48 accumulated symbols ending with an SFD symbol of weight -1 or 0, and the
# RMARKER 7 or 8 symbols after it. The fallback uses the old residual reports.

def drift_frame(ppm, last_weight, after, symbols=48, lead=600, segments=0):
    rate = cfo.drift_rate(cfo.ppm_fixed(cfo.word_for_ppm(ppm)))
    ppm_word = cfo.ppm_fixed(cfo.word_for_ppm(ppm))
    capture = lead + cfo.RFE_DLY_CYCLES
    samples = symbols * 508
    accumulated = list(range(capture, capture + (samples + 7) // 8))
    weights = [1 if (c - capture) * 8 < (symbols - 1) * 508 else last_weight
               for c in accumulated]
    rmarker = capture + (samples + after * 508) // 8
    end = rmarker + (cfo.STS_CYCLES * segments if segments else 0) + 200
    drift = cfo.Drift()
    slips = {}
    low = high = None
    for cycle in range(end):
        taken = cycle - 2
        if capture <= taken < accumulated[-1] + 1:
            value = drift.delayed(taken)
            low = value if low is None else min(low, value)
            high = value if high is None else max(high, value)
            drift.reference(low, high)
        slip = drift.step(rate, enabled=cycle >= capture + 2)
        if slip:
            slips[cycle + 1] = slip
    sets = cfo.DriftSets(capture, slips)
    total = count = 0
    for c, w in zip(accumulated, weights):
        sets.accumulate(c, w)
        total += w * drift.delayed(c)
        count += w
    sets.sts_cycles(rmarker, segments)
    res_mean = cfo.residual_mean(total, count)
    res_rmarker = cfo.residual_rmarker(drift.delayed(rmarker))
    delayed_slips = [(cycle + cfo.RFE_DLY_CYCLES, sign) for cycle, sign in slips.items()]
    exact = cfo.drift_float(ppm_word / 65536, accumulated, weights, rmarker, delayed_slips)
    return sets, ppm_word, rmarker, res_rmarker, res_mean, exact, len(slips)


worst_fit = worst_fallback = 0.0
slipped = 0
for ppm in (-40.0, -27.5, -20.0, -3.1, 0.0, 0.4, 13.0, 20.0, 33.3, 40.0):
    for last_weight, after in ((-1, 8), (0, 7), (1, 4)):
        sets, ppm_word, rmarker, res_rmarker, res_mean, exact, count = drift_frame(
            ppm, last_weight, after, symbols=60)
        rx_term, sts_term = sets.terms(ppm_word, rmarker)
        worst_fit = max(worst_fit, abs(rx_term + 0.5 - cfo.DRIFT_STEP * exact))
        fallback, _ = sets.terms(None, rmarker, res_rmarker, res_mean)
        worst_fallback = max(worst_fallback, abs(fallback - rx_term))
        slipped += count > 0
        expect(f"no STS term without STS at {ppm} ppm", sts_term == 0, f"{sts_term}")
# The term is floored at 1/1024 sample, so it lies up to one unit below the exact drift.
expect("drift term from the fitted offset", worst_fit <= 0.55, f"worst {worst_fit:.3f} units")

# The fallback holds two values rounded to 1/128 sample, eight units of the term each.
expect("fallback and fitted term at a steady word", worst_fallback <= 12,
       f"worst {worst_fallback} units")
expect("frames with slips in the drift test", slipped >= 6, f"{slipped}")

# STS term from the mean of the STS cycles, two segments at +37 ppm
sets, ppm_word, rmarker, _, _, _, _ = drift_frame(37.0, -1, 8, segments=2)
cycles = [rmarker + d for g in range(2)
          for d in range(cfo.STS_GAP_CYCLES + cfo.STS_CYCLES * g, cfo.STS_CYCLES * (g + 1))]
slips = [(cycle + cfo.RFE_DLY_CYCLES, sign) for cycle, sign in sets.slip_cycles]
exact = cfo.drift_float(ppm_word / 65536, cycles, [1] * len(cycles), rmarker, slips)
_, sts_term = sets.terms(ppm_word, rmarker)
expect("STS drift term", abs(sts_term + 0.5 - cfo.DRIFT_STEP * exact) <= 0.55,
       f"{sts_term} against {cfo.DRIFT_STEP * exact:.3f}")
expect("STS set size", sets.sts_count == 2 * (cfo.STS_CYCLES - cfo.STS_GAP_CYCLES),
       f"{sets.sts_count}")

# Flooring, saturation and empty sets
step = 3 << 19
for change, term in ((step, 12), (step + 1, 12), (step - 1, 11), (-step, -12),
                     (-step - 1, -13), (-1, -1), (1, 0)):
    seen = cfo.drift_term(change, 1, 0, 0, 1, 0)
    expect(f"term of X = {change} floored", seen == term, f"{seen} against {term}")
seen = cfo.drift_term(-(5 << 17) - 3, 3, 2, 0, 1, 0)
expect("term floored over the count", seen == -2, f"{seen}")
expect("one slip is one sample", cfo.drift_term(0, 4, 0, 0, 0, 1) == -1024,
       f"{cfo.drift_term(0, 4, 0, 0, 0, 1)}")
expect("term saturates", cfo.drift_term(1 << 27, 1, 0, 0, 300, 0) == cfo.DRIFT_MAX,
       f"{cfo.drift_term(1 << 27, 1, 0, 0, 300, 0)}")
expect("term saturates below", cfo.drift_term(-(1 << 27), 1, 0, 0, 300, 0) == -cfo.DRIFT_MAX,
       f"{cfo.drift_term(-(1 << 27), 1, 0, 0, 300, 0)}")
expect("empty set", cfo.drift_term(1000, 0, 5, 5, 5, 5) == 0 and
       cfo.drift_term(1000, -3, 5, 5, 5, 5) == 0, "not zero")
expect("fallback in 1/1024 sample", cfo.drift_fallback(-40, 45) == -680,
       f"{cfo.drift_fallback(-40, 45)}")
expect("fallback saturates", cfo.drift_fallback(30000, -30000) == cfo.DRIFT_MAX and
       cfo.drift_fallback(-30000, 30000) == -cfo.DRIFT_MAX, "no saturation")
expect("rate from the fitted offset",
       cfo.fit_rate(40 << 16) == -((40 * 65536 * cfo.RATE_CONSTANT) >> 20),
       f"{cfo.fit_rate(40 << 16)}")
expect("T saturates", cfo.DriftSets(0, {}).time(1 << 21) == cfo.DRIFT_TIME_MAX, "no saturation")

# ----------------------------------------------------------------------------
# Slip boundary of the RMARKER capture
# ----------------------------------------------------------------------------
# A slip of delayed cycle c at lane l has its first sample at s = 8 c + l. The
# RMARKER of an unmoved sample m0 moves by the slip when s <= m0, and the bit
# sfd_rmarker_skip marks a SKIP at m0 itself. With K_m counting exactly the
# slips up to B, the marker plus the drift term does not depend on where the
# slip fell, while K_d of the capture cycle counts a SKIP at lane 0 twice.
ppm_word = cfo.ppm_fixed(cfo.word_for_ppm(30.24))
capture = 1000
accumulated = list(range(capture, capture + 3000))
geometries = 0
for sign in (-1, 1):
    for slip_lane in (0, 3):
        slip_cycle = accumulated[-1] + 400
        slip_sample = 8 * (slip_cycle + cfo.RFE_DLY_CYCLES) + slip_lane
        sets = cfo.DriftSets(capture, {slip_cycle: sign})
        for cycle in accumulated:
            sets.accumulate(cycle)
        sums = {"rule": [], "per-cycle": []}
        for unmoved in range(slip_sample - 12, slip_sample + 13):
            moved = unmoved + sign if slip_sample <= unmoved else unmoved
            skip = int(sign < 0 and slip_sample == unmoved)
            geometries += skip
            cycle, lane = moved // 8, moved % 8
            rule, _ = sets.terms(ppm_word, cycle, lane=lane, skip=skip,
                                 lanes={slip_cycle: slip_lane})
            plain, _ = sets.terms(ppm_word, cycle)
            sums["rule"].append(1024 * (moved - unmoved) + rule)
            sums["per-cycle"].append(1024 * (moved - unmoved) + plain)
            step = sets.marker_step(cycle, lane, skip, {slip_cycle: slip_lane})
            extra = (sets.slips_marker(cycle, lane, skip, {slip_cycle: slip_lane})
                     - sets.slips_delayed(cycle))
            expect(f"r_m step of the boundary slip, sign {sign}, lane {slip_lane}, marker "
                   f"{unmoved - slip_sample:+}", step == -2048 * extra, f"{step} for {extra}")
        where = f"{'SKIP' if sign < 0 else 'REPEAT'} at lane {slip_lane}"
        spread = max(sums["rule"]) - min(sums["rule"])
        expect(f"marker and drift term agree around a {where}", spread <= 2,
               f"spread {spread} of 1/1024 sample: {sums['rule']}")
        spread = max(sums["per-cycle"]) - min(sums["per-cycle"])
        if sign < 0 and slip_lane == 0:
            expect(f"K_d of the capture cycle counts a {where} twice", spread >= 1000,
                   f"spread {spread}, so the test sees nothing")
expect("SKIP at the marker's own sample", geometries == 2, f"{geometries}")

# The SKIP of the marker's own sample at lane 0 moves the marker to lane 7 of
# the cycle before, and the capture adds it to K_m and to r_m.
sets = cfo.DriftSets(0, {500: -1})
marker = 8 * (500 + cfo.RFE_DLY_CYCLES) - 1
expect("SKIP named by the bit counted", sets.slips_marker(marker // 8, 7, 1) == -1,
       f"{sets.slips_marker(marker // 8, 7, 1)}")
expect("SKIP after the marker not counted", sets.slips_marker(marker // 8, 7, 0) == 0,
       f"{sets.slips_marker(marker // 8, 7, 0)}")
expect("r_m of the SKIP named by the bit a sample up", sets.marker_step(marker // 8, 7, 1) == 2048,
       f"{sets.marker_step(marker // 8, 7, 1)}")
expect("slip of the capture cycle after the marker's lane removed",
       cfo.DriftSets(0, {500: 1}).slips_marker(500 + cfo.RFE_DLY_CYCLES, 2, 0, {500: 5}) == 0,
       "counted")

# ----------------------------------------------------------------------------
# Template and STS reports, live residual
# ----------------------------------------------------------------------------
# A ramp of R_d over 100 symbols of 8 cycles, the last one of weight -1: the
# template holds the first 64, and the STS set has its own mean and span.
def ramp(cycle):
    return 3 * cycle - 1000


cycles = list(range(800))
weights = [1] * 792 + [-1] * 8
template = [c < 64 * 8 for c in cycles]
sts_cycles = list(range(2000, 2100))
reports = cfo.residual_reports(ramp, cycles, weights, template, sts_cycles)
values = [ramp(c) for c in cycles]
expect("preamble mean by CIR weight",
       reports["res_mean"] == cfo.residual_mean(sum(w * v for w, v in zip(weights, values)),
                                                sum(weights)), f"{reports['res_mean']}")
expect("template mean over the first 64 symbols",
       reports["res_tpl"] == cfo.residual_mean(sum(values[:512]), 512), f"{reports['res_tpl']}")
expect("width over every accumulated cycle by CIR weight",
       reports["res_span"] == width_decimal(*set_sums(values, weights)), f"{reports['res_span']}")
sts_values = [ramp(c) for c in sts_cycles]
expect("STS mean and width", (reports["res_sts"], reports["span_sts"])
       == (cfo.residual_mean(sum(sts_values), 100), width_decimal(*set_sums(sts_values))),
       f"{reports['res_sts']} {reports['span_sts']}")
short = cfo.residual_reports(ramp, cycles[:400], [1] * 400, [True] * 400)
expect("template mean equals the mean up to 64 symbols", short["res_tpl"] == short["res_mean"],
       f"{short}")
expect("no STS set", (short["res_sts"], short["span_sts"]) == (0, 0), f"{short}")
for delayed, live in ((0, 0), (7, 0), (8, 1), (-8, 0), (-9, -1), (-24, -1), (-25, -2),
                      (16 * 64 + 8, 65)):
    expect(f"live residual of R_d {delayed}", cfo.residual_live(delayed) == live,
           f"{cfo.residual_live(delayed)}")

# ----------------------------------------------------------------------------
# Restart of the slip state
# ----------------------------------------------------------------------------
# At +40 ppm the residual runs on through a restart. Slips stop until two
# cycles after the next capture, whose delayed residual becomes the new
# reference, and then centre on it again.
rate = cfo.drift_rate(cfo.ppm_fixed(cfo.word_for_ppm(40.0)))
drift = cfo.Drift()
restart_cycle = 3000
capture_cycle = 3400
seen = []
for cycle in range(12000):
    if cycle == restart_cycle:
        before = drift.residual
        drift.restart()
        expect("restart keeps R", drift.residual == before, f"{drift.residual} against {before}")
        expect("restart clears the slip count and the reference",
               (drift.slips, drift.low, drift.high) == (0, 0, 0),
               f"{drift.slips} {drift.low} {drift.high}")
    if cycle == capture_cycle:
        value = drift.delayed(cycle)
        drift.reference(value, value)
        drift.rearm()
    enabled = cycle < restart_cycle or cycle >= capture_cycle + 2
    if drift.step(rate, enabled=enabled):
        seen.append(cycle + 1)
expect("slips before the restart", any(c <= restart_cycle for c in seen), f"{seen}")
expect("no slip from the restart to two cycles after the capture",
       not any(restart_cycle < c <= capture_cycle + 2 for c in seen), f"{seen}")
after = [c for c in seen if c > capture_cycle + 2]
middle = (drift.low + drift.high) // 2
expect("first SKIP half a sample below the new reference",
       after and abs(drift.history[after[0] - 1] - (middle - 64 * 16)) <= (abs(rate) >> 16) + 1,
       f"slips {after[:2]}, R {drift.history[after[0] - 1] if after else None}, middle {middle}")

# The drift term of the new accumulation counts the slips from before the
# restart in K but not in its difference to the RMARKER.
ppm_word = cfo.ppm_fixed(cfo.word_for_ppm(40.0))
accumulated = list(range(capture_cycle, capture_cycle + 3048))
rmarker = capture_cycle + 3048 + 7 * 508 // 8
slips = {cycle: -1 for cycle in seen}
sets = cfo.DriftSets(capture_cycle, slips, detect=0)
for cycle in accumulated:
    sets.accumulate(cycle)
rx_term, _ = sets.terms(ppm_word, rmarker)
delayed_slips = [(cycle + cfo.RFE_DLY_CYCLES, -1) for cycle in seen]
exact = cfo.drift_float(ppm_word / 65536, accumulated, [1] * len(accumulated), rmarker,
                        delayed_slips)
expect("drift term after a restart", abs(rx_term + 0.5 - cfo.DRIFT_STEP * exact) <= 0.55,
       f"{rx_term} against {cfo.DRIFT_STEP * exact:.3f}, slips {seen[:4]}")
expect("slips before the restart reach K", sets.slips_delayed(rmarker) < -1,
       f"{sets.slips_delayed(rmarker)}")

# ----------------------------------------------------------------------------
# Own drift of the STS CIR
# ----------------------------------------------------------------------------
# At +10 ppm, N = 254 and one segment the STS samples lie about 0.25 sample of
# drift after the preamble's, so the two means and the two drift terms differ
# by that much, each against the float drift of its own samples.
frame = ranging.TimingFrame(10.0, symbols=48, symbol=254, segments=1)
gap = (frame.reports["res_sts"] - frame.reports["res_mean"]) / 128
expect("STS mean a quarter sample after the preamble mean", abs(gap + 0.25) <= 0.02, f"{gap:+.3f}")
word = cfo.ppm_fixed(cfo.word_for_ppm(10.0))
for name, term, cycles, weights in (
        ("RX", frame.drift_rx, frame.accumulated, frame.weights),
        ("STS", frame.drift_sts, frame.sts, [1] * len(frame.sts))):
    exact = cfo.DRIFT_STEP * cfo.drift_float(word / 65536, cycles, weights, frame.rmarker)
    expect(f"{name} drift term at +10 ppm", abs(term + 0.5 - exact) <= 0.55,
           f"{term} against {exact:.3f}")

for line in failures:
    print(f"FAIL {line}")
print(f"test_cfo: {len(failures)} failures")
sys.exit(1 if failures else 0)
