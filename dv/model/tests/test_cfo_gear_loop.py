#!/usr/bin/env python3
# ============================================================================
# test_cfo_gear_loop.py : stability of the gears of blocks and STS sums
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

# Fixed gears and the wide first updates of the 31-chip modes
GEAR0 = (1, 3)
GEAR1 = (2, 5)
GEAR_UPDATES = 8
WIDE_FIRST = (0, 0)
WIDE_NEXT = (1, 2)
WIDE_UPDATES = 4

# Extra delay over which the last gear must stay stable
MARGIN_CYCLES = 32
DELAY_STEP = 16

QUARTER_TURN = 16384
WORDS_PER_PPM = 2 ** 22 / 19231
TEMPLATE_MAX = 64
SEQUENCE_UPDATES = 80
STS_RESIDUAL_PPM = 2.5

LEGAL = [(kp, ki) for kp in range(2, 16) for ki in range(4, 16)]
REGISTER = [(kp, ki) for kp in range(16) for ki in range(16)]


def last_gear(kp, ki):
    """Shifts of the last gear for a CFO_CFG field value, 0 selecting the default."""
    kp = kp or 3
    ki = ki or 7
    si = max(ki, 4)
    return min(max(kp, 2), si - 2), si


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
def sequence(source, last):
    shifts = []
    for update in range(SEQUENCE_UPDATES):
        if source.wide and update < WIDE_UPDATES:
            shifts.append(WIDE_FIRST if update == 0 else WIDE_NEXT)
        elif update < GEAR_UPDATES:
            shifts.append(GEAR0)
        elif update < 2 * GEAR_UPDATES:
            shifts.append(GEAR1)
        else:
            shifts.append(last)
    return shifts


def pull_in(source, last):
    """Largest angle of a projection or partial sum of each update while the gears pull in an offset.

    The template adds every window until it holds 64, so a projection is taken
    against the mean phase of the windows before it. A partial sum is taken
    against the first one. The load of an update reaches the NCO at the delay
    of its source after the centre of what it measured.
    """
    offset = source.coarse_ppm * WORDS_PER_PPM
    span = source.symbol or source.period
    per_update = source.block
    windows = SEQUENCE_UPDATES * per_update + 1
    length = windows * span + source.delay + span
    words = np.full(length, offset)
    integral = offset
    gain = source.recip / 65536
    phases = []
    peaks = []
    for update, (shift_p, shift_i) in enumerate(sequence(source, last)):
        phase = -np.concatenate(([0.0], np.cumsum(words))) / 256
        first = 1 + update * per_update
        angles = []
        for window in range(len(phases), first + per_update):
            start = window * span + source.lag
            phases.append(float(np.mean(phase[start:start + span])))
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


failures = []

# ----------------------------------------------------------------------------
# Spectral radius of every gear at the delay of every source
# ----------------------------------------------------------------------------
print("source    period  delay  gear 0  gear 1  last gear, worst legal pair       "
      "register  former rule")
for source in SOURCES:
    weights = {delay: step_weights(source.period, delay) for delay in source.delays}
    nominal = weights[source.delay]

    gears = [radius(source, GEAR0, nominal), radius(source, GEAR1, nominal)]
    for name, value in zip(("gear 0", "gear 1"), gears):
        if value >= 1.0:
            failures.append(f"{source.name}: {name} spectral radius {value:.4f}")

    mapped = {last_gear(kp, ki) for kp, ki in LEGAL}
    registers = {last_gear(kp, ki) for kp, ki in REGISTER}
    values = {}
    for shifts in registers:
        values[shifts] = max(radius(source, shifts, weights[delay]) for delay in source.delays)
    worst = max(mapped, key=lambda shifts: values[shifts])
    worst_register = max(values.values())
    for shifts, value in values.items():
        if value >= 1.0:
            failures.append(f"{source.name}: last gear {shifts} spectral radius {value:.6f}")

    former = sum(1 for pair in LEGAL if radius(source, pair, nominal) >= 1.0)

    print(f"{source.name:8}  {source.period / 8:6.1f}  {source.delay / 8:5.1f}  {gears[0]:6.4f}  "
          f"{gears[1]:6.4f}  {values[worst]:.6f} at sp, si = {worst[0]:2}, {worst[1]:2}  "
          f"{worst_register:.6f}  {former:3} of {len(LEGAL)} unstable")

# The rule must also be needed: the former rule has unstable legal pairs
if not any(radius(SOURCES[0], pair, step_weights(SOURCES[0].period, SOURCES[0].delay)) >= 1.0
           for pair in [(15, 4), (8, 8)]):
    failures.append("KP 15, KI 4 and KP 8, KI 8 stable at N = 62, so the model sees nothing")

changed = sum(1 for kp, ki in LEGAL if last_gear(kp, ki) != (kp, ki))
print(f"the rule changes {changed} of {len(LEGAL)} legal pairs; delays from the measured centre "
      f"to the NCO, last gear checked up to {MARGIN_CYCLES} cycles beyond")

# ----------------------------------------------------------------------------
# Gear sequence from the coarse error, template included
# ----------------------------------------------------------------------------
print("source    offset, ppm  peak angle, gears 0 and 1  peak angle, default  "
      "legal pairs past a quarter turn")
for source in SOURCES:
    default = pull_in(source, last_gear(0, 0))
    gears = float(max(default[:2 * GEAR_UPDATES]))
    peaks = {shifts: max(pull_in(source, shifts)) for shifts in {last_gear(*pair) for pair in LEGAL}}
    drifting = [pair for pair in LEGAL if peaks[last_gear(*pair)] >= QUARTER_TURN]
    print(f"{source.name:8}  {source.coarse_ppm:11.1f}  {gears:24.0f}  {max(default):19.0f}  "
          f"{len(drifting):3} of {len(LEGAL)}")
    if gears >= QUARTER_TURN:
        failures.append(f"{source.name}: angle {gears:.0f} in gears 0 and 1")
    if max(default) >= QUARTER_TURN:
        failures.append(f"{source.name}: angle {max(default):.0f} at the default KP and KI")

for failure in failures:
    print(f"FAIL {failure}")
print("PASS" if not failures else "FAILED")
sys.exit(1 if failures else 0)
