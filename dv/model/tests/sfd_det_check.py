#!/usr/bin/env python3
# ============================================================================
# sfd_det_check.py : template peaks against noise for the detection check
# ============================================================================
"""Usage: python3 dv/model/tests/sfd_det_check.py [frames] [N ...] [--noise N] [--jobs N]
                                                  [--pnr DB] [--cfar N=FACTOR ...] [--save FILE]
                                                  [--load FILE ...]

Frames at the accumulated-CIR PNR of the figure runs (30 dB) go from the channel through the
front end, acquisition, DIFF projections, coarse word and fine loop of the model, and the template
of the tracking windows is kept after each of its first 16 symbols, with the sum of the window
powers. The acquisition runs at the bench's CFAR factor of 0x1A unless --cfar gives one for a
symbol length (ACQ_CFG format, hex). Each symbol length runs these channels with a random
fractional delay: line of sight, the multipath channel of the testbench (a first path 3 to 6 dB
below the strongest, up to two more paths of 0.2 to 0.5, all within 16 samples of the strongest),
the fixed three-path channel of section 5.4 of the NVU-1 SFD Unit Specification, three fixed
channels of comparable paths, the six- and seven-path channels of the paths tests, random
channels of comparable paths (2 to 4 paths within 16 samples, at least 2 samples apart, the first
at 0.5 to 0.9 of the strongest when it is not the strongest, the others at 0.3 to 0.9) and random
channels of 5 to 7 paths of 0.6 to 1.0 under the same spacing. The fixed channels get a quarter of
the frames. At N = 62 two short-preamble channels run line-of-sight frames of the example 8-symbol
SFD table whose template starts 3 to 6 symbols before the SFD, so that its looks hold SFD
symbols, one at the noise of the other channels and one at the level of the bench's
short-preamble tests. A detection is genuine when a path lies within taps 16 - L to 16 + 2L of
its first window, that is in its peak slot or one tap either side. Noise frames run the same chain
on noise alone with the detection forced on a random slot. Decoy frames (a quarter of the frames)
carry a line of sight 20 dB above the noise of the other channels, and their detection is moved
whole slots ahead so that the window ends 20 or more samples before the path.

The statistic of the specification finds a path when the strongest adjacent pair S stands above
either noise figure, the scatter of the windows, 256 (n - 1) S >= F V with V = n Q - E, or the
other taps, 240 S >= F (E - S), and the weakest aligned group of four taps G holds at most a
quarter of S. The former check, either figure with the share floor 5 S >= E in place of the quiet
group, runs as the column "Former", and either figure with neither as "Noise tests". For these, for each figure alone and for the candidates below
(the pair and the strongest tap against the other taps without the quiet group, the strongest
three adjacent taps and two or three taps anywhere against the other taps) the script finds the
lowest FACTOR at which the noise templates find a path at either look in no more than 1 of 1,000,
and counts the genuine detections that find no path at either look. It then prints the ratio
quantiles and the verdicts per symbol length, the noise templates that find a path by FACTOR, the
table of section 5.4 at the lowest FACTOR and at the default of 131 next to the scatter alone and
the former check, the weakest margins, the decoys that find a path and the short-preamble frames
without a path by the SFD symbols in their first look. The looks are at SYMS and at the second
look count (14 at SYMS 7), and the defaults of DET_CFG are marked. --jobs (3 unless given) sets
the worker processes, --pnr (30 unless given) raises the noise of every frame by 30 - PNR dB, and
--save and --load keep the templates of a run for a later report.
"""

import math
import multiprocessing
import os
import pickle
import random
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import air, cfo, channel, pulse, rx, sfd  # noqa: E402

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

AMPLITUDE = 16.0
PSR = 64
SHORT_SYMBOL = 62
SHORT_TAIL = 24
# template windows ahead of the SFD in the short-preamble frames
SHORT_BEFORE = (3, 4, 5, 6)
# noise of the short frames at the level of range_short_n62_p32_s12 (sigma 12 at amplitude 40)
BENCH_SIGMA = 12.0 * AMPLITUDE / 40.0
SHORT_KINDS = ("short", "short_bench")
# decoy frames: a line of sight 20 dB above the other channels, the detection moved whole
# slots ahead so that the window ends before the path and its pulse
DECOY_NOISE = 0.1
DECOY_CLEAR = 20
ACQ_M = 4
ACQ_CFAR = 0x1A
LOAD_CYC = 22
SETTLE_CYC = 80
PROJ_CYC = 7
MODE_CYC = 3
TEMPLATE_MAX = 16
LENGTHS = (4, 6, 7, 8, 12, 14, 16)
CHECK_SYMS = (6, 7, 8)
FACTORS = (96, 104, 108, 110, 112, 116, 120, 128, 136)
OLD_FACTOR = 131
# accumulated-CIR PNR of MODES, in dB
PNR = 30.0
# noise templates allowed to find a path at either look
NOISE_RATE = 1e-3
# coarse word error beyond which the template holds no path, in ppm
COARSE_MISS = 20.0
STATISTICS = ("union", "noise", "others", "scatter", "pair", "floor", "plain", "tap", "triple",
              "top2", "top3")
PAIR_STATISTICS = ("union", "noise", "others", "scatter", "pair", "floor", "plain")
QUIET_STATISTICS = ("union", "noise", "others")
# share floor of the former check, 5 S >= E
FLOOR = 5
CHANNELS = ("los", "multipath", "fixed", "three", "four", "close", "comparable", "six",
            "seven", "many", "short", "short_bench")
FIXED_KINDS = ("fixed", "three", "four", "close", "six", "seven")
# noise seed base of each part, in units of 100,000
SEED_SLOTS = (None, "los", "multipath", "fixed", "three", "four", "close", "comparable", "noise0",
              "noise1", "noise2", "noise3", "short", "short_bench", "six", "seven", "many", "decoy")
JOBS = 3
HEADS = {"union": "Either", "noise": "Scatter", "others": "Other taps", "pair": "Other taps alone",
         "scatter": "Scatter alone", "floor": "Former", "plain": "Noise tests"}

# Fixed channels: (delay from the first path, amplitude), and the phases of the first one.
# Channel three has its strongest path half a sample between taps at the detection check.
FIXED_PATHS = {"fixed": ((0.0, 0.6), (8.599, 1.0), (15.241, 0.5)),
               "three": ((0.0, 0.796), (5.607, 1.0), (15.928, 0.846)),
               "four": ((0.0, 0.580), (3.884, 0.852), (6.385, 0.855), (11.628, 1.0)),
               "close": ((0.0, 0.817), (4.400, 0.720), (7.203, 1.0), (9.797, 0.651)),
               "six": ((0.0, 1.000), (2.413, 0.865), (5.132, 0.749), (7.291, 0.954),
                       (10.319, 0.863), (15.501, 0.789)),
               "seven": ((0.0, 0.693), (2.142, 0.807), (4.525, 0.689), (7.300, 0.801),
                         (9.674, 1.000), (11.725, 0.725), (14.769, 0.885))}
FIXED_PHASES = (0.96, 5.95, 5.70)
HALF_SAMPLE = {"three", "six", "seven"}
NCO_MOD = 1 << rx.NCO_BITS
DC_SHIFT = 8

CODES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases",
                     "example_codes.svh")

# symbol length: spread, code length, noise sigma of the figure run at 30 dB
MODES = {62: (2, 31, 10.5487756),
         124: (4, 31, 12.4810052),
         254: (2, 127, 27.301807),
         508: (4, 127, 26.9383865)}


def code_words(length):
    """Example code of the given length from the stored code table."""
    words = {}
    with open(CODES) as handle:
        for match in re.finditer(r"EXAMPLE_CODE(\d+)_(\d)\s*=\s*32'h([0-9A-F_]+)", handle.read()):
            if int(match.group(1)) == length:
                words[int(match.group(2))] = int(match.group(3).replace("_", ""), 16)
    return sum(word << (32 * index) for index, word in words.items())


# ----------------------------------------------------------------------------
# Channel and front end
# ----------------------------------------------------------------------------

def render(link, stream, count):
    """channel.render for one antenna, with every pulse of every path placed at once."""
    e = link["ppm"] * 1e-6
    origin = link["latency"] + link["reference"]
    n = np.arange(count)
    signal = np.zeros(count, dtype=complex)
    marks = np.flatnonzero(stream)
    for delay, gain in link["paths"]:
        if not len(marks):
            break
        centres = origin + (marks - link["reference"]) / (1.0 + e) + delay
        offsets = np.arange(-pulse.SPAN, pulse.SPAN + 1)
        index = np.floor(centres)[:, None].astype(np.int64) + offsets[None, :]
        values = gain * stream[marks][:, None] * pulse.pulse(index - centres[:, None])
        keep = (index >= 0) & (index < count)
        np.add.at(signal, index[keep], values[keep])
    rotation = 2 * math.pi * e * link["carrier_ratio"] * (n - origin)
    out = signal * np.exp(1j * rotation)
    noise_i, noise_q = channel.noise_samples(link["seed"], 0, count)
    return out + link["sigma"] * (noise_i + 1j * noise_q)


class FrontEnd:
    """DC loop and rotator of nvu_rfe over the whole run, with the NCO loads of the frame.

    Output sample j is ADC sample j + 8, as in the cycle model rx.FrontEnd started in cycle 0
    with the AGC off. Only the rotator is rerun after a load.
    """

    def __init__(self, adc_i, adc_q):
        adc_i = np.asarray(adc_i[8:], dtype=np.int64)
        adc_q = np.asarray(adc_q[8:], dtype=np.int64)
        cycles = len(adc_i) // 8
        self.count = 8 * cycles
        sums = [2 * adc_i[:self.count].reshape(cycles, 8).sum(axis=1),
                2 * adc_q[:self.count].reshape(cycles, 8).sum(axis=1)]

        # DC estimate, each increment taking effect four cycles later
        scale = 1 << (rx.DC_INC_SHIFT - DC_SHIFT)
        dc = np.zeros((2, cycles), dtype=np.int64)
        for part in range(2):
            acc = 0
            pending = [0] * rx.DC_DELAY
            column = sums[part].tolist()
            for cycle in range(cycles):
                acc = rx.clamp(acc + pending[cycle % rx.DC_DELAY], rx.DC_ACC_MIN, rx.DC_ACC_MAX)
                level = acc >> rx.DC_FRAC
                dc[part, cycle] = level
                pending[cycle % rx.DC_DELAY] = (column[cycle] - 8 * level) * scale
        self.y_i = 2 * adc_i[:self.count] - np.repeat(dc[0], 8)
        self.y_q = 2 * adc_q[:self.count] - np.repeat(dc[1], 8)
        self.phase = np.zeros(self.count, dtype=np.int64)
        self.cos = np.array(rx.COS_TABLE, dtype=np.int64)
        self.sin = np.array(rx.SIN_TABLE, dtype=np.int64)
        self.out_i = np.zeros(self.count, dtype=np.int64)
        self.out_q = np.zeros(self.count, dtype=np.int64)
        self.rotate(0)

    def load(self, cycle, word):
        """A load in output cycle L sets the word of samples 8L on."""
        first = 8 * cycle
        if first >= self.count:
            return
        steps = np.arange(self.count - first, dtype=np.int64)
        self.phase[first:] = (self.phase[first] + steps * word) % NCO_MOD
        self.rotate(first)

    def rotate(self, first):
        address = ((self.phase[first:] + (1 << 15)) % NCO_MOD) >> 16
        c = self.cos[address]
        s = self.sin[address]
        y_i = self.y_i[first:]
        y_q = self.y_q[first:]
        self.out_i[first:] = np.clip((y_i * c + y_q * s + 256) >> 9, -512, 511)
        self.out_q[first:] = np.clip((y_q * c - y_i * s + 256) >> 9, -512, 511)


def window_at(front, start, code, spread):
    """Correlator taps start to start + 31 of nvu_acq on the current front-end output."""
    span = (len(code) - 1) * spread
    quantized_i = rx.requantize(front.out_i[start:start + 32 + span])
    quantized_q = rx.requantize(front.out_q[start:start + 32 + span])
    corr_i = np.zeros(32, dtype=np.int64)
    corr_q = np.zeros(32, dtype=np.int64)
    for i, c in enumerate(code):
        if c:
            corr_i += c * quantized_i[i * spread:i * spread + 32]
            corr_q += c * quantized_q[i * spread:i * spread + 32]
    return corr_i + 1j * corr_q


# ----------------------------------------------------------------------------
# Frame
# ----------------------------------------------------------------------------

def channel_paths(kind, rng):
    """(delay from the strongest path, complex gain) of each path, the strongest of gain 1."""
    if kind in ("los", "decoy") + SHORT_KINDS:
        return [(0.0, complex(math.cos(p), math.sin(p))) for p in [rng.uniform(0, 2 * math.pi)]]
    if kind in FIXED_PATHS:
        paths = FIXED_PATHS[kind]
        strongest = max(paths, key=lambda path: path[1])[0]
        if kind == "fixed":
            phases = FIXED_PHASES
        else:
            phases = [rng.uniform(0, 2 * math.pi) for _ in paths]
        return [(d - strongest, a * complex(math.cos(p), math.sin(p)))
                for (d, a), p in zip(paths, phases)]
    if kind in ("comparable", "many"):
        count = rng.randrange(2, 5) if kind == "comparable" else rng.randrange(5, 8)
        delays = [0.0]
        for p in range(1, count):
            room = 16.0 - delays[-1] - 2.0 * (count - p)
            delays.append(delays[-1] + 2.0 + room * rng.uniform(0.0, 1.0) / (count - p))
        strongest = rng.randrange(count)
        if kind == "many":
            gains = [rng.uniform(0.6, 1.0) for _ in range(count)]
        else:
            gains = [rng.uniform(0.3, 0.9) for _ in range(count)]
            if strongest != 0:
                gains[0] = rng.uniform(0.5, 0.9)
        gains[strongest] = 1.0
        return [(d - delays[strongest], a * complex(math.cos(p), math.sin(p)))
                for d, a, p in zip(delays, gains, [rng.uniform(0, 2 * math.pi) for _ in delays])]
    first = 10.0 ** (rng.uniform(-6.0, -3.0) / 20.0)
    first_delay = -(2.0 + rng.uniform(0.0, 14.0))
    paths = [(first_delay, first), (0.0, 1.0)]
    for _ in range(rng.randrange(3)):
        paths.append((first_delay + 2.0 + rng.uniform(0.0, 14.0), rng.uniform(0.2, 0.5)))
    return [(d, a * complex(math.cos(p), math.sin(p)))
            for (d, a), p in zip(paths, [rng.uniform(0, 2 * math.pi) for _ in paths])]


def check_samples(symbol):
    """Samples from the preamble start to the check window at SYMS 7, about: one and a half
    acquisition rounds, the coarse symbols, the load and settling time and 7 template symbols."""
    return ((3 * ACQ_M // 2 + cfo.coarse_symbols(symbol) + 7) * symbol
            + 8 * (LOAD_CYC + SETTLE_CYC))


def frame(symbol, code, seed, rng, signal=True, cfar=ACQ_CFAR, kind="los", sfd_at=None,
          pnr=PNR):
    """Templates after 1 to TEMPLATE_MAX symbols of one frame, or None without a detection.

    A signal frame carries the preamble after a random lead of noise over the channel kind
    and is detected by the acquisition model. A noise frame has no preamble and its detection
    is forced on a random slot after the same lead. The short kinds are lines of sight whose
    preamble of sfd_at symbols is followed by the SFD and noise alone.
    """
    spread, length, sigma = MODES[symbol]
    if kind == "short_bench":
        sigma = BENCH_SIGMA
    elif kind == "decoy":
        sigma *= DECOY_NOISE
    sigma *= 10.0 ** ((PNR - pnr) / 20.0)
    ppm = rng.uniform(-40.0, 40.0)
    delay = rng.uniform(21.0, 46.0)
    if kind in HALF_SAMPLE:
        # the drift to the check moves the path by about ppm x 1e-6 x check_samples
        delay = math.floor(delay) + 0.5 + ppm * 1e-6 * check_samples(symbol)
    shape = channel_paths(kind, rng)
    lead = 12 * symbol + rng.randrange(4 * symbol)
    config = {"prf": air.PRF_HIGH if spread == 2 else air.PRF_LOW, "code": code, "psr": PSR,
              "sfd": sfd.table_elements(sfd.EXAMPLE_SFD8, 8), "sts_segments": 0,
              "rate": air.RATE_LOW, "payload": None}
    if sfd_at is not None:
        config["psr"] = sfd_at
        header = np.concatenate([air.shr(config), np.zeros(SHORT_TAIL * symbol)])
    else:
        header = air.shr(config)[:PSR * symbol]
    stream = np.zeros(lead + len(header), dtype=float)
    if signal:
        stream[lead:] = header
    link = channel.default_channel()
    link.update({"paths": [(delay + d, AMPLITUDE * g) for d, g in shape],
                 "ppm": ppm, "sigma": sigma, "seed": seed, "reference": lead})
    count = (len(stream) + 400) // 8 * 8
    adc_i, adc_q = channel.adc(render(link, stream, count), 0.0)
    front = FrontEnd(adc_i, adc_q)
    arrival = link["latency"] + lead + delay - 8

    # detection with the NCO at zero
    if signal:
        detection, _, _ = rx.Acquisition(code, spread, ACQ_M, cfar).run(front.out_i,
                                                                       front.out_q)
        if detection is None:
            return None
        peak = detection["peak_sample"]
        last_cycle = detection["last_cycle"]
        if kind == "decoy":
            peak -= rng.randrange(-(-DECOY_CLEAR // spread), 17) * spread
    else:
        peak = lead - rng.randrange(4 * symbol) // spread * spread
        last_cycle = peak // 8 + rng.randrange(symbol // 8 + 1)
    detect = last_cycle + rx.ACQ_DET_LAT
    k = 1
    while (peak - 16 + k * symbol) // 8 < detect - rx.ACQ_CORR_LAT + 2 + k:
        k += 1
    first_start = peak - 16 + k * symbol

    # path positions in the window, from tap 16, the strongest path first
    offsets = []
    for relative in [0.0] + [d for d, _ in shape if d != 0.0]:
        offset = (arrival + relative - (first_start + 16)) % symbol
        offsets.append(offset - symbol if offset > symbol / 2 else offset)

    # DIFF windows, coarse word, then template windows with the fine loop
    count_diff = cfo.coarse_symbols(symbol)
    block = cfo.MODES[symbol][2]
    previous = None
    diff = []
    coarse_done = None
    loop = None
    template = None
    templates = []
    squares = []
    values = []
    u = 0
    while len(templates) < TEMPLATE_MAX:
        start = first_start + u * symbol
        u += 1
        if start + 32 + (length - 1) * spread >= front.count:
            return None
        ready = start // 8 + 4 + rx.ACQ_CORR_LAT + PROJ_CYC
        window = window_at(front, start, code, spread)
        if coarse_done is None or coarse_done > ready - PROJ_CYC + MODE_CYC:
            if previous is not None and loop is None:
                product = sfd.projection(list(previous), list(window), diff=True)
                diff.append((sat24(int(product.real) >> 8), sat24(int(product.imag) >> 8)))
                if len(diff) == count_diff:
                    word = cfo.coarse_word(0, sum(v[0] for v in diff), sum(v[1] for v in diff),
                                           symbol)
                    front.load(ready + LOAD_CYC, word)
                    coarse_done = ready + LOAD_CYC + SETTLE_CYC
                    loop = cfo.Loop(word, wide=cfo.MODES[symbol][4])
            previous = window
            continue
        real = window.real.astype(np.int64)
        imag = window.imag.astype(np.int64)
        squares.append(int(np.sum(real * real + imag * imag)) + (squares[-1] if squares else 0))
        if template is None:
            template = window.copy()
            first_symbol = round((start + 16 - arrival) / symbol)
        else:
            projection = np.sum(np.conj(template) * window)
            values.append((sat24(int(projection.real) >> 8), sat24(int(projection.imag) >> 8)))
            template = template + window
            if len(values) == block:
                front.load(ready + LOAD_CYC, loop.block(values, symbol))
                values = []
        templates.append(template.copy())
    coarse_ppm = cfo.ppm_float(cfo.signed(loop.coarse, 24)) if loop else math.nan
    return {"templates": np.array(templates), "squares": np.array(squares, dtype=np.int64),
            "offset": offsets[0], "offsets": offsets, "ppm": ppm,
            "coarse_error": coarse_ppm - ppm, "delay": delay, "first_symbol": first_symbol}


def sat24(value):
    return max(min(value, (1 << 23) - 1), -(1 << 23))


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def tap_powers(templates):
    real = np.rint(templates.real).astype(np.int64)
    imag = np.rint(templates.imag).astype(np.int64)
    return real * real + imag * imag


def pair_peak(power):
    """Stronger tap of the lowest strongest adjacent pair, the lower tap on a tie."""
    start = np.argmax(power[..., :-1] + power[..., 1:], axis=-1)
    left = np.take_along_axis(power, start[..., None], axis=-1)[..., 0]
    right = np.take_along_axis(power, start[..., None] + 1, axis=-1)[..., 0]
    return start + (right > left)


class Terms:
    """S, t_p and the noise figures of a check statistic on every template length n = 1 to 16.

    For the pair statistics S is the strongest adjacent pair. "union", the statistic of the
    specification, finds a path when S stands above either the scatter of the windows
    V = n Q - E, 256 (n - 1) S >= F V, or the other taps, 240 S >= F (E - S), and the weakest
    aligned group of four taps G holds at most a quarter of S. "noise" is the scatter test with
    the quiet group, "others" the test against the other taps with it, and "scatter" and
    "pair" are these two without it. "floor" is the former check, either figure with the share
    floor 5 S >= E in place of the quiet group. For the others S is the
    power of the strongest tap, of the strongest three adjacent taps, or of the strongest two or
    three taps anywhere, k the taps that it holds, a path when 8 (32 - k) S >= F (E - S). t_p
    is the stronger tap of the strongest adjacent pair for the pair statistics and the
    strongest tap for the others.
    """

    def __init__(self, frames, statistic):
        templates = np.array([f["templates"] for f in frames])
        power = tap_powers(templates)
        energy = power.sum(axis=-1)
        pair = statistic in PAIR_STATISTICS
        self.energy = energy
        self.statistic = statistic
        groups = power.reshape(power.shape[:-1] + (8, sfd.DET_GROUP)).sum(axis=-1)
        self.quiet = groups.min(axis=-1)
        self.peak = pair_peak(power) if pair else np.argmax(power, axis=-1)
        if pair:
            self.top, taps = (power[..., :-1] + power[..., 1:]).max(axis=-1), 2
        elif statistic == "tap":
            self.top, taps = power.max(axis=-1), 1
        elif statistic == "triple":
            self.top, taps = (power[..., :-2] + power[..., 1:-1] + power[..., 2:]).max(axis=-1), 3
        else:
            taps = int(statistic[-1])
            self.top = np.sort(power, axis=-1)[..., -taps:].sum(axis=-1)

        # (scale, noise term) of each figure, a path above any of them
        self.figures = []
        if statistic in ("union", "noise", "scatter", "floor", "plain"):
            count = np.arange(1, TEMPLATE_MAX + 1)
            squares = np.array([f["squares"] for f in frames])
            self.figures.append((256 * (count - 1), count * squares - energy))
        if statistic not in ("noise", "scatter"):
            self.figures.append((np.full(TEMPLATE_MAX, 8 * (32 - taps)), energy - self.top))

    def ratio(self, n):
        """FACTOR on the line of the template of n symbols, a path when it reaches F."""
        return np.max([scale[n - 1] * self.top[:, n - 1] / np.maximum(rest[:, n - 1], 1)
                       for scale, rest in self.figures], axis=0)

    def path(self, n, factor):
        s = self.top[:, n - 1]
        above = np.zeros(len(s), dtype=bool)
        for scale, rest in self.figures:
            above |= scale[n - 1] * s >= factor * rest[:, n - 1]
        found = (s > 0) & above
        if self.statistic in QUIET_STATISTICS:
            found &= sfd.DET_QUIET * self.quiet[:, n - 1] <= s
        elif self.statistic == "floor":
            found &= FLOOR * s >= self.energy[:, n - 1]
        return found


def looks(terms, symbols, symbol, factor, spread):
    """Path and centred flags at the first look and at the second one."""
    flags = []
    for n in (symbols, sfd.second_look_count(symbols, symbol)):
        p = terms.peak[:, n - 1]
        centred = (p >= 16 - spread // 2) & (p <= 16 + spread + spread // 2)
        flags.append((terms.path(n, factor), centred))
    return flags


def verdicts(terms, symbols, symbol, factor, spread):
    """Counts of pass and re-centre (or abandon after one) at the first look, the same at the
    second look, and abandon for no path at both."""
    (path, centred), (again, centred_again) = looks(terms, symbols, symbol, factor, spread)
    second = ~path & again
    return tuple(int(np.sum(flags)) for flags in (path & centred, path & ~centred,
                                                  second & centred_again, second & ~centred_again,
                                                  ~path & ~again))


def found(terms, symbols, symbol, factor, spread):
    """Templates that find a path at the first look, and at either look."""
    (path, _), (again, _) = looks(terms, symbols, symbol, factor, spread)
    return int(np.sum(path)), int(np.sum(path | again))


def quantiles(values, points):
    return [float(np.quantile(values, p)) for p in points]


def genuine_of(results, kind):
    return results["genuine"][kind]


def noise_limit(results):
    return int(NOISE_RATE * sum(len(results[m]["noise"]) for m in results))


def lowest_factor(results, statistic, symbols):
    """Lowest FACTOR whose noise templates find a path at either look no more often than
    the limit, pooled over the symbol lengths."""
    terms = {m: Terms(results[m]["noise"], statistic) for m in results}
    limit = noise_limit(results)
    for factor in range(1, 256):
        total = sum(found(terms[m], symbols, m, factor, MODES[m][0])[1] for m in results)
        if total <= limit:
            return factor
    return 255


def compare(results):
    """Candidate statistics at SYMS 7, each at the lowest FACTOR whose noise templates find a
    path at either look in no more than NOISE_RATE of them."""
    symbols = sfd.DET_SYMS_DEFAULT
    modes = sorted(results)
    noise_total = sum(len(results[m]["noise"]) for m in modes)
    print(f"\nCandidate statistics at SYMS {symbols}, looks at {symbols} and the second look, "
          f"all symbol lengths pooled, {noise_total} noise templates, at most "
          f"{noise_limit(results)} finding a path")
    counts = {kind: sum(len(genuine_of(results[m], kind)) for m in modes) for kind in CHANNELS}
    header = "  ".join(f"{kind + ' /' + str(counts[kind]):>16}" for kind in CHANNELS)
    print(f"  {'statistic':>9}  {'FACTOR':>6}  {'noise':>5}  {header}")
    print(f"  {'':>9}  {'':>6}  {'':>5}  no path at either look, of them with the coarse word "
          f"{COARSE_MISS:.0f} ppm or more off, weakest margin of the others")
    chosen = {}
    for statistic in STATISTICS:
        chosen[statistic] = lowest_factor(results, statistic, symbols)
        factor = chosen[statistic]
        noise_found = sum(found(Terms(results[m]["noise"], statistic), symbols, m, factor,
                                MODES[m][0])[1] for m in modes)
        cells = []
        for kind in CHANNELS:
            lost = missed = 0
            margin = math.inf
            for m in modes:
                frames = genuine_of(results[m], kind)
                if not frames:
                    continue
                terms = Terms(frames, statistic)
                again = sfd.second_look_count(symbols, m)
                best = np.maximum(terms.ratio(symbols), terms.ratio(again))
                miss = np.array([abs(f["coarse_error"]) > COARSE_MISS for f in frames])
                none = ~terms.path(symbols, factor) & ~terms.path(again, factor)
                lost += int(np.sum(none))
                missed += int(np.sum(none & miss))
                if np.any(~miss):
                    margin = min(margin, 10 * math.log10(best[~miss].min() / factor))
            cells.append(f"{lost:4d} {missed:4d} {margin:+6.2f} dB")
        print(f"  {statistic:>9}  {factor:6d}  {noise_found:5d}  " + "  ".join(
            f"{cell:>16}" for cell in cells))

    # pair over the quiet bound QUIET G, and the former share floor 5 S / E, at the better look
    for name, bound in (("quiet", "1/" + str(sfd.DET_QUIET)), ("share", "1/" + str(FLOOR))):
        cells = []
        for kind in CHANNELS:
            margin = math.inf
            for m in modes:
                frames = [f for f in genuine_of(results[m], kind)
                          if abs(f["coarse_error"]) <= COARSE_MISS]
                if not frames:
                    continue
                terms = Terms(frames, "union")
                looks_n = (symbols, sfd.second_look_count(symbols, m))
                if name == "quiet":
                    best = np.maximum(*(terms.top[:, n - 1] / np.maximum(
                        sfd.DET_QUIET * terms.quiet[:, n - 1], 1) for n in looks_n))
                else:
                    best = np.maximum(*(FLOOR * terms.top[:, n - 1] / np.maximum(
                        terms.energy[:, n - 1], 1) for n in looks_n))
                margin = min(margin, 10 * math.log10(best.min()))
            cells.append(f"{margin:+6.2f} dB")
        print(f"  {name:>9}  {bound:>6}  {'':>5}  " + "  ".join(f"{cell:>16}" for cell in cells)
              + f"   weakest margin of the {name} rule")
    return chosen


def table(results, rules):
    """The table of section 5.4 for each (statistic, FACTOR) at SYMS 7."""
    symbols = sfd.DET_SYMS_DEFAULT
    modes = sorted(results)
    rows = []
    total = sum(len(results[m]["noise"]) for m in modes)
    counts = []
    for statistic, factor in rules:
        first = either = 0
        for m in modes:
            one, two = found(Terms(results[m]["noise"], statistic), symbols, m, factor,
                             MODES[m][0])
            first += one
            either += two
        counts.append((first, either))
    rows.append(("Noise, path at the first look", [f"{c[0]} of {total:,}" for c in counts]))
    rows.append(("Noise, path at either look", [f"{c[1]} of {total:,}" for c in counts]))
    names = {"los": "Line of sight", "multipath": "Multipath", "fixed": "Fixed channel",
             "three": "Three comparable paths", "four": "Four paths, strongest last",
             "close": "Four close paths", "comparable": "Random comparable paths",
             "six": "Six comparable paths", "seven": "Seven comparable paths",
             "many": "Random 5 to 7 paths",
             "short": "Short preamble", "short_bench": "Short preamble, bench level"}
    for kind in CHANNELS:
        cells = {"none": [], "second": [], "off": []}
        for statistic, factor in rules:
            none = second = off = size = 0
            for m in modes:
                frames = genuine_of(results[m], kind)
                if not frames:
                    continue
                terms = Terms(frames, statistic)
                (path, _), (again, _) = looks(terms, symbols, m, factor, MODES[m][0])
                strongest = np.array([f["offset"] for f in frames])
                none += int(np.sum(~path & ~again))
                second += int(np.sum(~path & again))
                off += int(np.sum(path & (np.abs(terms.peak[:, symbols - 1] - 16 - strongest)
                                          > 1)))
                size += len(frames)
            cells["none"].append(f"{none} of {size:,}")
            cells["second"].append(f"{second} of {size:,}")
            cells["off"].append(f"{off} of {size:,}")
        rows.append((f"{names[kind]}, no path at either look", cells["none"]))
        rows.append((f"{names[kind]}, second look needed", cells["second"]))
        rows.append((f"{names[kind]}, t_p off the strongest path", cells["off"]))
    width = max(len(r[0]) for r in rows)
    heads = [f"{HEADS[s]}, F {f}" for s, f in rules]
    print(f"\nTemplates at SYMS {symbols} and the second look, all symbol lengths")
    print(f"  {'':<{width}}  " + "  ".join(f"{h:>19}" for h in heads))
    for name, cells in rows:
        print(f"  {name:<{width}}  " + "  ".join(f"{c:>19}" for c in cells))


def decoy_report(results, rules):
    """Decoy templates that find a path at either look, and of them those whose passing look
    has t_p in the pass window, by symbol length."""
    symbols = sfd.DET_SYMS_DEFAULT
    print(f"\nDecoys, window {DECOY_CLEAR} or more samples ahead of a line of sight at noise "
          f"x{DECOY_NOISE}, path at either look / of them centred")
    print(f"  {'N':>4}  {'frames':>6}  " + "  ".join(f"{HEADS[s] + ', F ' + str(f):>22}"
                                                    for s, f in rules))
    for m in sorted(results):
        frames = [f for f in results[m].get("decoy", [])
                  if min(abs(o) for o in f["offsets"]) >= DECOY_CLEAR - MODES[m][0]]
        if not frames:
            continue
        cells = []
        for statistic, factor in rules:
            (path, centred), (again, centred_again) = looks(Terms(frames, statistic), symbols, m,
                                                            factor, MODES[m][0])
            late = (path & centred) | (~path & again & centred_again)
            cells.append(f"{int(np.sum(path | again))} / {int(np.sum(late))}")
        terms = Terms(frames, "scatter")
        spans = []
        for n in (symbols, sfd.second_look_count(symbols, m)):
            above = terms.path(n, sfd.DET_FACTOR_DEFAULT)
            spans += list(terms.quiet[above, n - 1] / terms.top[above, n - 1])
        quiet = (f"   G / S {min(spans):.2f} to {max(spans):.2f} over {len(spans)} looks above "
                 f"the scatter" if spans else "")
        print(f"  {m:4d}  {len(frames):6d}  " + "  ".join(f"{c:>22}" for c in cells) + quiet)


def factor_table(results, statistics, factors):
    """Noise templates that find a path at the first look and at either look, pooled over the
    symbol lengths, by FACTOR."""
    symbols = sfd.DET_SYMS_DEFAULT
    modes = sorted(results)
    total = sum(len(results[m]["noise"]) for m in modes)
    terms = {s: {m: Terms(results[m]["noise"], s) for m in modes} for s in statistics}
    print(f"\nNoise templates that find a path, first / either look, of {total:,}")
    print(f"  {'FACTOR':>6}  " + "  ".join(f"{HEADS[s]:>18}" for s in statistics))
    for factor in factors:
        cells = []
        for statistic in statistics:
            counts = [found(terms[statistic][m], symbols, m, factor, MODES[m][0]) for m in modes]
            cells.append(f"{sum(c[0] for c in counts)} / {sum(c[1] for c in counts)}")
        print(f"  {factor:6d}  " + "  ".join(f"{c:>18}" for c in cells))
    for statistic in statistics:
        by_mode = [found(terms[statistic][m], symbols, m, sfd.DET_FACTOR_DEFAULT, MODES[m][0])[1]
                   for m in modes]
        print(f"  {HEADS[statistic]} at FACTOR {sfd.DET_FACTOR_DEFAULT}, either look, by N: "
              + ", ".join(f"{c} of {len(results[m]['noise'])} at {m}"
                          for c, m in zip(by_mode, modes)))


def margins(results, factor):
    """Weakest margins in dB at the better look of the genuine templates whose coarse word lies
    within COARSE_MISS of the offset: the noise tests (the larger of the two), the quiet group
    S / 4 G and the former share floor 5 S / E. The short preambles go by the SFD symbols in
    their first look."""
    symbols = sfd.DET_SYMS_DEFAULT
    rows = []
    for kind in CHANNELS:
        groups = []
        for m in sorted(results):
            frames = [f for f in genuine_of(results[m], kind)
                      if abs(f["coarse_error"]) <= COARSE_MISS]
            if not frames:
                continue
            if kind in SHORT_KINDS:
                for before in SHORT_BEFORE:
                    chosen = [f for f in frames if f["before"] == before]
                    count = symbols - before
                    groups.append((f"{kind}, {count} SFD symbol" + ("s" if count > 1 else ""), m,
                                   chosen))
            else:
                groups.append((kind, m, frames))
        names = []
        for name, m, frames in groups:
            if not frames:
                continue
            terms = Terms(frames, "union")
            looks_n = (symbols, sfd.second_look_count(symbols, m))
            noise = np.maximum(*(terms.ratio(n) / factor for n in looks_n))
            quiet = np.maximum(*(terms.top[:, n - 1] / np.maximum(
                sfd.DET_QUIET * terms.quiet[:, n - 1], 1) for n in looks_n))
            share = np.maximum(*(FLOOR * terms.top[:, n - 1] / np.maximum(
                terms.energy[:, n - 1], 1) for n in looks_n))
            values = [10 * math.log10(v.min()) for v in (noise, quiet, share)]
            if name in names:
                row = rows[[r[0] for r in rows].index(name)]
                row[1] = [min(a, b) for a, b in zip(row[1], values)]
            else:
                names.append(name)
                rows.append([name, values])
    print(f"\nWeakest margins in dB at the better look, coarse word within {COARSE_MISS:.0f} ppm")
    print(f"  {'channel':<26}  {'noise tests, F ' + str(factor):>18}  {'quiet 4 G <= S':>14}  "
          f"{'share 5 S >= E':>14}")
    for name, values in rows:
        print(f"  {name:<26}  {values[0]:+18.1f}  {values[1]:+14.1f}  {values[2]:+14.1f}")


def near_report(results, factor):
    """Genuine templates that the noise tests pass at either look, those of them whose better look
    stands less than 3 dB above FACTOR, and of each those that the quiet group turns away at both
    looks, pooled over the symbol lengths."""
    symbols = sfd.DET_SYMS_DEFAULT
    print(f"\nQuiet group at FACTOR {factor}: templates passed by the noise tests / turned away by "
          f"the quiet group, all and within 3 dB of FACTOR")
    print(f"  {'channel':>12}  {'all':>16}  {'within 3 dB':>16}  {'worst G / S':>11}")
    for kind in CHANNELS:
        counts = [0, 0, 0, 0]
        worst = 0.0
        for m in sorted(results):
            frames = genuine_of(results[m], kind)
            if not frames:
                continue
            plain = Terms(frames, "plain")
            union = Terms(frames, "union")
            looks_n = (symbols, sfd.second_look_count(symbols, m))
            passed = plain.path(looks_n[0], factor) | plain.path(looks_n[1], factor)
            kept = union.path(looks_n[0], factor) | union.path(looks_n[1], factor)
            near = np.maximum(*(plain.ratio(n) for n in looks_n)) < 2 * factor
            counts[0] += int(np.sum(passed))
            counts[1] += int(np.sum(passed & ~kept))
            counts[2] += int(np.sum(passed & near))
            counts[3] += int(np.sum(passed & near & ~kept))
            if np.any(passed & near):
                ratio = np.minimum(*(union.quiet[:, n - 1] / np.maximum(union.top[:, n - 1], 1)
                                     for n in looks_n))
                worst = max(worst, float(ratio[passed & near].max()))
        if counts[0]:
            print(f"  {kind:>12}  {counts[1]:>6} of {counts[0]:<6,}  {counts[3]:>6} of "
                  f"{counts[2]:<6,}  " + (f"{worst:11.2f}" if counts[2] else f"{'-':>11}"))


def short_report(results, factor, kind):
    """Short-preamble templates without a path, by the SFD symbols in the first look."""
    symbols = sfd.DET_SYMS_DEFAULT
    rules = [("noise", factor), ("others", factor), ("union", factor), ("floor", OLD_FACTOR)]
    if SHORT_SYMBOL not in results:
        return
    frames = genuine_of(results[SHORT_SYMBOL], kind)
    if not frames:
        return
    spread = MODES[SHORT_SYMBOL][0]
    level = "noise sigma %.2f" % (BENCH_SIGMA if kind == "short_bench" else MODES[SHORT_SYMBOL][2])
    print(f"\nShort preamble at N = {SHORT_SYMBOL}, {level}, template starting 3 to 6 symbols "
          f"before the SFD, no path at the first look / at either look")
    print(f"  {'SFD symbols in the first look':>29}  " + "  ".join(
        f"{HEADS[s] + ', F ' + str(f):>22}" for s, f in rules))
    for before in SHORT_BEFORE + (None,):
        chosen = [f for f in frames if before is None or f["before"] == before]
        cells = []
        for statistic, rule_factor in rules:
            (path, _), (again, _) = looks(Terms(chosen, statistic), symbols, SHORT_SYMBOL,
                                          rule_factor, spread)
            cells.append(f"{int(np.sum(~path))} / {int(np.sum(~path & ~again))} of "
                         f"{len(chosen):,}")
        label = "all" if before is None else str(symbols - before)
        print(f"  {label:>29}  " + "  ".join(f"{c:>22}" for c in cells))


def report(symbol, results):
    spread = MODES[symbol][0]
    noise = results["noise"]
    print(f"\nN = {symbol}: " + ", ".join(
        f"{len(genuine_of(results, kind))} {kind}" for kind in CHANNELS)
        + f" genuine detections, {len(results['elsewhere'])} detections without a path in the "
        f"peak slot, {len(noise)} forced noise detections")
    if not noise:
        return
    empty = Terms(noise, "union")
    print(f"  R = max(256 (n - 1) S / V, 240 S / (E - S)) of the strongest adjacent pair, a path "
          f"when R >= FACTOR and {sfd.DET_QUIET} G <= S, "
          f"centred when t_p lies in {16 - spread // 2} to {16 + spread + spread // 2}")
    print(f"  {'channel':>10}  {'SYMS':>4}  {'genuine min':>11}  {'0.1 %':>6}  {'1 %':>6}  "
          f"{'median':>6}  {'t_p':>7}  {'noise med':>9}  {'99 %':>6}  {'99.9 %':>6}  {'max':>6}")
    for kind in CHANNELS:
        frames = genuine_of(results, kind)
        if not frames:
            continue
        offsets = np.array([f["offset"] for f in frames])
        real = Terms(frames, "union")
        for n in LENGTHS:
            if n < 2:
                continue
            good = real.ratio(n)
            bad = empty.ratio(n)
            peak = real.peak[:, n - 1]
            g = [good.min()] + quantiles(good, (0.001, 0.01, 0.5))
            b = quantiles(bad, (0.5, 0.99, 0.999)) + [bad.max()]
            print(f"  {kind:>10}  {n:4d}  {g[0]:11.2f}  {g[1]:6.2f}  {g[2]:6.2f}  {g[3]:6.2f}  "
                  f"{peak.min():3d} {peak.max():3d}  {b[0]:9.2f}  {b[1]:6.2f}  {b[2]:6.2f}  "
                  f"{b[3]:6.2f}")
        print(f"  {kind:>10}  strongest path {offsets.min():+.2f} to {offsets.max():+.2f} "
              f"samples from tap 16")
    print("  verdicts (pass, re-centre) at the first look and at the second, then no path at both")
    defaults = sfd.det_fields(0)
    for kind in CHANNELS:
        frames = genuine_of(results, kind)
        if not frames:
            continue
        real = Terms(frames, "union")
        print(f"  {kind}")
        print(f"  {'SYMS':>4}  {'FACTOR':>6}  {'genuine':>17}  {'second look':>11}  "
              f"{'abandon':>7}  {'noise':>12}  {'second look':>11}")
        for n in CHECK_SYMS:
            for factor in FACTORS:
                good = verdicts(real, n, symbol, factor, spread)
                bad = verdicts(empty, n, symbol, factor, spread)
                mark = "  default" if (factor, n) == defaults else ""
                print(f"  {n:4d}  {factor:6d}  {good[0]:5d} {good[1]:4d} /{len(frames):<5d}  "
                      f"{good[2]:5d} {good[3]:5d}  {good[4]:7d}  {bad[0]:3d} {bad[1]:3d} "
                      f"/{len(noise):<5d}  {bad[2]:5d} {bad[3]:5d}{mark}")


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

def short_frame(symbol, code, seed, rng, cfar, before, kind, pnr):
    """Frame whose template starts the given number of symbols before the SFD.

    A first run with a long preamble finds the symbol of the first template window, and the
    same draws then run with the SFD placed that many symbols later. Acquisition and the
    coarse word end before the SFD, so both runs share their windows up to the one before
    the SFD, whose late taps already correlate with the first SFD symbol.
    """
    state = rng.getstate()
    probe = frame(symbol, code, seed, rng, cfar=cfar, kind=kind, pnr=pnr)
    if probe is None:
        return None
    rng.setstate(state)
    result = frame(symbol, code, seed, rng, cfar=cfar, kind=kind,
                   sfd_at=probe["first_symbol"] + before, pnr=pnr)
    if result is None or result["first_symbol"] != probe["first_symbol"] \
            or not np.array_equal(result["templates"][:before - 1],
                                  probe["templates"][:before - 1]):
        raise RuntimeError(f"short frame {seed}: the runs differ ahead of the SFD")
    result["before"] = before
    return result


def run_part(part):
    """Frames of one channel kind (or noise) of one symbol length, each part with its own
    random draws. Signal frames are sorted into genuine detections, whose peak slot holds a
    path, and the others."""
    symbol, kind, count, seed_name, cfar, pnr = part
    spread, length, _ = MODES[symbol]
    code = rx.code_elements(code_words(length), length)
    rng = random.Random(f"{seed_name}-{symbol}-{kind}")

    base = 100000 * SEED_SLOTS.index(kind)
    results = {"genuine": {k: [] for k in CHANNELS}, "elsewhere": [], "noise": [], "decoy": []}
    index = 0
    taken = 0
    while taken < count:
        index += 1
        if kind.startswith("noise"):
            result = frame(symbol, code, base + index, rng, signal=False, pnr=pnr)
        elif kind in SHORT_KINDS:
            result = short_frame(symbol, code, base + index, rng, cfar,
                                 SHORT_BEFORE[taken % len(SHORT_BEFORE)], kind, pnr)
        else:
            result = frame(symbol, code, base + index, rng, cfar=cfar, kind=kind, pnr=pnr)
        if result is None:
            continue
        taken += 1
        if kind.startswith("noise"):
            results["noise"].append(result)
        elif kind == "decoy":
            results["decoy"].append(result)
        elif any(-spread <= offset <= 2 * spread for offset in result["offsets"]):
            results["genuine"][kind].append(result)
        else:
            results["elsewhere"].append(result)
    return symbol, results


def run_modes(symbols, frames, noise_frames, factors, jobs, pnr):
    """Every part of every symbol length over the worker processes, merged per symbol length.
    The noise frames of a symbol length run in four parts."""
    parts = []
    for symbol in symbols:
        cfar = factors.get(symbol, ACQ_CFAR)
        for kind in CHANNELS:
            if kind in SHORT_KINDS and symbol != SHORT_SYMBOL:
                continue
            count = max(frames // 4, 1) if kind in FIXED_KINDS else frames
            parts.append((symbol, kind, count, "det-check", cfar, pnr))
        parts.append((symbol, "decoy", max(frames // 4, 1), "det-check", cfar, pnr))
        for quarter in range(4):
            parts.append((symbol, f"noise{quarter}", (noise_frames + 3 - quarter) // 4,
                          "det-check", cfar, pnr))
    # the longest parts first
    parts.sort(key=lambda p: -p[0] * p[2])
    results = {symbol: {"genuine": {k: [] for k in CHANNELS}, "elsewhere": [], "noise": [],
                        "decoy": []}
               for symbol in symbols}
    with multiprocessing.Pool(jobs) as pool:
        for symbol, part in pool.imap_unordered(run_part, parts):
            merged = results[symbol]
            for kind in CHANNELS:
                merged["genuine"][kind] += part["genuine"][kind]
            merged["elsewhere"] += part["elsewhere"]
            merged["decoy"] += part["decoy"]
            merged["noise"] += part["noise"]
    return results


def main(argv):
    save = None
    loads = []
    factors = {}
    words = []
    noise_frames = None
    jobs = JOBS
    pnr = PNR
    arguments = iter(argv)
    for word in arguments:
        if word == "--save":
            save = next(arguments)
        elif word == "--load":
            loads.append(next(arguments))
        elif word == "--cfar":
            symbol, factor = next(arguments).split("=")
            factors[int(symbol)] = int(factor, 16)
        elif word == "--noise":
            noise_frames = int(next(arguments))
        elif word == "--pnr":
            pnr = float(next(arguments))
        elif word == "--jobs":
            jobs = int(next(arguments))
        else:
            words.append(word)
    frames = int(words[0]) if words else 200
    symbols = [int(w) for w in words[1:]] or [62, 124, 254, 508]
    results = {}
    if loads:
        for path in loads:
            with open(path, "rb") as handle:
                results.update(pickle.load(handle))
    else:
        results = run_modes(symbols, frames, noise_frames or frames, factors, jobs, pnr)
        if save:
            with open(save, "wb") as handle:
                pickle.dump(results, handle)
    for symbol in sorted(results):
        report(symbol, results[symbol])
    chosen = compare(results)
    default = sfd.det_fields(0)[0]
    rules = [("union", chosen["union"]), ("noise", chosen["union"]), ("floor", OLD_FACTOR),
             ("plain", OLD_FACTOR)]
    if default != chosen["union"]:
        rules.insert(1, ("union", default))
    factor_table(results, ("union", "noise", "others", "floor"),
                 sorted({110, 120, 124, 127, 128, 130, OLD_FACTOR, 132, chosen["union"]}))
    table(results, rules)
    margins(results, default)
    near_report(results, default)
    decoy_report(results, rules)
    for kind in SHORT_KINDS:
        short_report(results, chosen["union"], kind)
        if default != chosen["union"]:
            short_report(results, default, kind)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
