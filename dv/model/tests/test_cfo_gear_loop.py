#!/usr/bin/env python3
# ============================================================================
# test_cfo_gear_loop.py : gear ladder of blocks and STS sums
# ============================================================================

import sys

import numpy as np

# Pipeline latencies in cycles, from the port cycle of a sample
RFE_LAT = 5
CORR_LAT = 68
WINDOW_CYCLES = 4
PROJ_LAT = 7
LOAD_LAT = 22
NCO_LAT = 1
DELAY_CYCLES = 96
STS_LAT = 5

# Gear ladder and the wide first updates of the 31-chip modes
GEAR0 = (1, 3)
GEAR_STEP = (1, 2)
GEAR_UPDATES = 8
GEAR_MAX = 12
COUNT_MAX = 16384
WIDE_FIRST = (0, 0)
WIDE_NEXT = (1, 2)
WIDE_UPDATES = 4

# Extra delay over which every gear after gear 0 must stay stable
MARGIN_CYCLES = 32
DELAY_STEP = 16

QUARTER_TURN = 16384
WORDS_PER_PPM = 2 ** 22 / 19231
TEMPLATE_MAX = 64
STS_RESIDUAL_PPM = 2.5

# Pull-in checked over 4,096 symbols at N = 62 and the same time at every source
PREAMBLE_SAMPLES = 4096 * 62

LEGAL = [(kp, ki) for kp in range(2, 16) for ki in range(4, 16)]
REGISTER = [(kp, ki) for kp in range(16) for ki in range(16)]


def last_gear(kp, ki):
    """Shifts of the last gear for a CFO_CFG field value, 0 selecting the default."""
    kp = kp or 3
    ki = ki or 7
    si = max(ki, 4)
    return min(max(kp, 2), si - 2), si


def gear(update):
    """Gear of the update counted k from 0: gear g >= 1 starts at update 2^(g+2)."""
    return min((min(update, COUNT_MAX) >> 3).bit_length(), GEAR_MAX)


def ladder(kp, ki, update):
    last_p, last_i = last_gear(kp, ki)
    step = gear(update)
    return (min(GEAR0[0] + GEAR_STEP[0] * step, last_p),
            min(GEAR0[1] + GEAR_STEP[1] * step, last_i))


def three_gears(kp, ki, update):
    """Three gears for comparison: (1, 3) and (2, 5) for eight updates each, then the last gear."""
    if update < GEAR_UPDATES:
        return GEAR0
    if update < 2 * GEAR_UPDATES:
        return (2, 5)
    return last_gear(kp, ki)


class Source:
    """One phase source: update period and delay from its measured centre to the NCO, in samples."""

    def __init__(self, name, symbol, block, lag, period, delay, recip, coarse_ppm):
        self.name = name
        self.symbol = symbol
        self.block = block
        self.lag = lag
        self.period = period
        self.delay = delay
        self.recip = recip
        self.coarse_ppm = coarse_ppm
        self.wide = symbol in (62, 124)
        self.updates = -(-PREAMBLE_SAMPLES // period)
        lowest = 8 * (LOAD_LAT + NCO_LAT) + period // 2
        self.delays = list(range(lowest, delay + 8 * MARGIN_CYCLES + 1, DELAY_STEP))
        if delay not in self.delays:
            self.delays.append(delay)


def block_source(symbol, block, lanes, recip, coarse_ppm):
    # The last window of a block starts at cycle C and loads W in cycle C + 107.
    # Its correlator outputs cover taps 0 to 31 and the N - L samples after each.
    load = 8 * (WINDOW_CYCLES + RFE_LAT + CORR_LAT + PROJ_LAT + LOAD_LAT + NCO_LAT)
    lag = (31 - lanes) // 2
    delay = load - lag + (block - 2) * symbol // 2
    return Source(f"N = {symbol}", symbol, block, lag, block * symbol, delay, recip, coarse_ppm)


def sts_source():
    # A partial sum spans 1,024 samples of the delayed stream and is driven
    # five cycles after the input cycle that starts the next one.
    load = 8 * (RFE_LAT + DELAY_CYCLES + STS_LAT + LOAD_LAT + NCO_LAT)
    return Source("STS", 0, 1, 0, 1024, load + 512, 16384, STS_RESIDUAL_PPM)


# Coarse error that 1 frame in 400 exceeds, NVU-1 Offset Tracker Specification, section 5.2
SOURCES = [
    block_source(62, 8, 2, 33825, 15.7),
    block_source(124, 4, 4, 33825, 13.9),
    block_source(254, 2, 2, 33026, 10.4),
    block_source(508, 1, 4, 33026, 5.0),
    sts_source(),
]


# ----------------------------------------------------------------------------
# Linear map of one update with a fixed phase reference
# ----------------------------------------------------------------------------
def step_weights(period, delay):
    """Weight of the word offset of the m-th load back in the phase step of an update.

    The update measures the mean phase of one period, so its step against the
    previous update weights the samples of the two periods around the sample
    delay samples before its load by a triangle. One sample at word offset w
    turns the phase by w / 256 in 2^-16 turn.
    """
    depth = (delay + period) // period + 2
    offsets = np.arange(-period + 1, period)
    back = np.maximum(1, (delay - offsets + period - 1) // period)
    weights = np.zeros(depth + 1)
    np.add.at(weights, back, (period - np.abs(offsets)) / period / 256)
    return weights


def loop_matrix(source, shift_p, shift_i, weights):
    """One update as a linear map of (e, I, W_1, ..., W_depth), the word offsets newest first."""
    depth = len(weights) - 1
    size = 2 + depth
    gain = source.recip / 65536
    matrix = np.zeros((size, size))
    matrix[0, 0] = 1.0
    matrix[0, 2:] = -weights[1:]
    matrix[1] = matrix[0] * gain / 2 ** shift_i
    matrix[1, 1] += 1.0
    matrix[2] = matrix[1] + matrix[0] * gain / 2 ** shift_p
    for row in range(3, size):
        matrix[row, row - 1] = 1.0
    return matrix


def radius(source, shifts, weights):
    return float(max(abs(np.linalg.eigvals(loop_matrix(source, *shifts, weights)))))


# ----------------------------------------------------------------------------
# Gear sequence with the SFD template, window by window
# ----------------------------------------------------------------------------
def sequence(source, rule, kp, ki):
    shifts = []
    for update in range(source.updates):
        if source.wide and update < WIDE_UPDATES:
            shifts.append(WIDE_FIRST if update == 0 else WIDE_NEXT)
        else:
            shifts.append(rule(kp, ki, update))
    return tuple(shifts)


def pull_in(source, shifts):
    """Largest angle of a projection or partial sum of each update while the gears pull in an offset.

    The template adds every window until it holds 64, so a projection is taken
    against the mean phase of the windows before it. A partial sum is taken
    against the first one. The load of an update reaches the NCO at the delay
    of its source after the centre of what it measured, which is always after
    the last sample of that update, so the phase is extended update by update.
    """
    offset = source.coarse_ppm * WORDS_PER_PPM
    span = source.symbol or source.period
    per_update = source.block
    windows = len(shifts) * per_update + 1
    length = windows * span + source.lag + source.delay + span
    words = np.full(length, offset)
    phase = np.zeros(length + 1)
    known = 0
    integral = offset
    gain = source.recip / 65536
    phases = []
    peaks = []
    for update, (shift_p, shift_i) in enumerate(shifts):
        first = 1 + update * per_update
        end = (first + per_update) * span + source.lag
        phase[known + 1:end + 1] = phase[known] - np.cumsum(words[known:end]) / 256
        known = end
        for window in range(len(phases), first + per_update):
            start = window * span + source.lag
            phases.append(float(np.mean(phase[start:start + span])))
        angles = []
        for window in range(first, first + per_update):
            if source.symbol:
                reference = float(np.mean(phases[:min(window, TEMPLATE_MAX)]))
            else:
                reference = phases[0]
            angles.append(phases[window] - reference)
        peaks.append(max(abs(angle) for angle in angles))
        frequency = float(np.mean(angles)) * gain
        integral += frequency / 2 ** shift_i
        centre = (first * span + (first + per_update) * span) // 2 + source.lag
        words[centre + source.delay:] = integral + frequency / 2 ** shift_p
    return np.array(peaks)


def drifting(source, rule):
    """Legal pairs whose angle passes a quarter turn, and the largest angle of each pair."""
    peaks = {}
    cache = {}
    for pair in LEGAL:
        shifts = sequence(source, rule, *pair)
        if shifts not in cache:
            cache[shifts] = float(max(pull_in(source, shifts)))
        peaks[pair] = cache[shifts]
    return [pair for pair in LEGAL if peaks[pair] >= QUARTER_TURN], peaks


failures = []

# ----------------------------------------------------------------------------
# Ladder rules
# ----------------------------------------------------------------------------
starts = [next(k for k in range(COUNT_MAX + 1) if gear(k) == step) for step in range(GEAR_MAX + 1)]
print("gear starts at update " + ", ".join(str(start) for start in starts))
defaults = [ladder(0, 0, update) for update in (0, 7, 8, 15, 16, 31, 32, COUNT_MAX)]
if defaults != [(1, 3), (1, 3), (2, 5), (2, 5), (3, 7), (3, 7), (3, 7), (3, 7)]:
    failures.append(f"default KP and KI give {defaults}, not (1, 3), (2, 5) and (3, 7)")

rungs = {}
for kp, ki in REGISTER:
    for update in starts:
        shifts = ladder(kp, ki, update)
        rungs.setdefault(shifts, gear(update))
        if shifts[1] - shifts[0] < 2:
            failures.append(f"KP {kp}, KI {ki}: gear {gear(update)} has sp, si = {shifts}")
    if ladder(kp, ki, COUNT_MAX) != last_gear(kp, ki):
        failures.append(f"KP {kp}, KI {ki}: the ladder does not end at the last gear")

# ----------------------------------------------------------------------------
# Spectral radius of every rung at the delay of every source
# ----------------------------------------------------------------------------
# Gear 0 is checked at the nominal delay, every later rung also up to the margin.
print(f"{len(rungs)} rungs in the register field")
print("source    period  delay  gear 0  worst later rung              KP and KI as they stand")
for source in SOURCES:
    weights = {delay: step_weights(source.period, delay) for delay in source.delays}
    nominal = weights[source.delay]

    first = radius(source, GEAR0, nominal)
    if first >= 1.0:
        failures.append(f"{source.name}: gear 0 spectral radius {first:.4f}")

    values = {}
    for shifts, step in rungs.items():
        if step == 0:
            continue
        values[shifts] = max(radius(source, shifts, weights[delay]) for delay in source.delays)
        if values[shifts] >= 1.0:
            failures.append(f"{source.name}: rung {shifts} spectral radius {values[shifts]:.6f}")
    worst = max(values, key=values.get)

    former = sum(1 for pair in LEGAL if radius(source, pair, nominal) >= 1.0)

    print(f"{source.name:8}  {source.period / 8:6.1f}  {source.delay / 8:5.1f}  {first:6.4f}  "
          f"{values[worst]:.6f} at sp, si = {worst[0]:2}, {worst[1]:2}  "
          f"{former:3} of {len(LEGAL)} unstable")

# The gap must also be needed: KP and KI taken as they stand have unstable legal pairs
if not any(radius(SOURCES[0], pair, step_weights(SOURCES[0].period, SOURCES[0].delay)) >= 1.0
           for pair in [(15, 4), (8, 8)]):
    failures.append("KP 15, KI 4 and KP 8, KI 8 stable at N = 62, so the model sees nothing")

changed = sum(1 for kp, ki in LEGAL if last_gear(kp, ki) != (kp, ki))
print(f"the gap changes the last gear of {changed} of {len(LEGAL)} legal pairs; delays from the "
      f"measured centre to the NCO, later rungs checked up to {MARGIN_CYCLES} cycles beyond")

# ----------------------------------------------------------------------------
# Gear sequence from the coarse error, template included
# ----------------------------------------------------------------------------
print("source    offset, ppm  updates  peak angle, ladder  worst pair  "
      "past a quarter turn, ladder  three gears")
former_drift = 0
for source in SOURCES:
    drift, peaks = drifting(source, ladder)
    worst = max(peaks, key=peaks.get)
    former, _ = drifting(source, three_gears)
    former_drift += len(former)
    print(f"{source.name:8}  {source.coarse_ppm:11.1f}  {source.updates:7}  {peaks[worst]:18.0f}  "
          f"{worst[0]:4}, {worst[1]:2}  {len(drift):14} of {len(LEGAL)}  "
          f"{len(former):6} of {len(LEGAL)}")
    for kp, ki in drift:
        failures.append(f"{source.name}: KP {kp}, KI {ki} angle {peaks[(kp, ki)]:.0f} "
                        f"passes a quarter turn")

# The check must also see the drift of three gears with a slow last gear
if former_drift == 0:
    failures.append("three gears hold every legal pair, so the pull-in check sees nothing")

for failure in failures:
    print(f"FAIL {failure}")
print("PASS" if not failures else "FAILED")
sys.exit(1 if failures else 0)
