#!/usr/bin/env python3
# ============================================================================
# sfd_det_check.py : template peaks against noise for the detection check
# ============================================================================
"""Usage: python3 dv/model/tests/sfd_det_check.py [frames] [N ...] [--cfar N=FACTOR ...]
                                                  [--save FILE] [--load FILE ...]

Frames at the accumulated-CIR PNR of the figure runs (30 dB) go from the channel through the
front end, acquisition, DIFF projections, coarse word and fine loop of the model, and the template
of the tracking windows is kept after each of its first 16 symbols. The acquisition runs at the
bench's CFAR factor of 0x1A unless --cfar gives one for a symbol length (ACQ_CFG format, hex).
Each symbol length runs three channels with a random fractional delay: line of sight, the
multipath channel of the testbench (a first path 3 to 6 dB below the strongest, up to two more
paths of 0.2 to 0.5, all within 16 samples of the strongest) and the fixed three-path channel of
section 5.4 of the NVU-1 SFD Unit Specification. A detection is genuine when a path lies within
taps 16 - L to 16 + 2L of its first window, that is in its peak slot or one tap either side.
Noise frames run the same chain on noise alone with the detection forced on a random slot.

For each candidate statistic (strongest tap, strongest adjacent pair, strongest three adjacent
taps, strongest two and three taps anywhere) the script finds the lowest FACTOR at which the
noise templates find no more paths than the strongest tap does at FACTOR 104, and counts the
genuine detections that find no path at either look. For the statistic of the specification it
then prints the ratio quantiles and the verdict table, and it counts the first looks whose t_p
lies more than one tap from the strongest path, with t_p by the pair and by the strongest tap. The looks are at SYMS and at the second
look count (14 at SYMS 7), and the defaults of DET_CFG are marked.
"""

import math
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
ACQ_M = 4
ACQ_CFAR = 0x1A
LOAD_CYC = 22
SETTLE_CYC = 80
PROJ_CYC = 7
MODE_CYC = 3
TEMPLATE_MAX = 16
LENGTHS = (4, 6, 7, 8, 12, 14, 16)
CHECK_SYMS = (6, 7, 8)
FACTORS = (104, 112, 120, 128, 131, 136, 144, 152, 160)
OLD_FACTOR = 104
# coarse word error beyond which the template holds no path, in ppm
COARSE_MISS = 20.0
STATISTICS = ("tap", "pair", "triple", "top2", "top3")
CHANNELS = ("los", "multipath", "fixed")

# Fixed channel of the specification: (delay from the strongest path, amplitude, phase)
FIXED_PATHS = ((-8.599, 0.6, 0.96), (0.0, 1.0, 5.95), (6.642, 0.5, 5.70))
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
    if kind == "los":
        return [(0.0, complex(math.cos(p), math.sin(p))) for p in [rng.uniform(0, 2 * math.pi)]]
    if kind == "fixed":
        return [(d, a * complex(math.cos(p), math.sin(p))) for d, a, p in FIXED_PATHS]
    first = 10.0 ** (rng.uniform(-6.0, -3.0) / 20.0)
    first_delay = -(2.0 + rng.uniform(0.0, 14.0))
    paths = [(first_delay, first), (0.0, 1.0)]
    for _ in range(rng.randrange(3)):
        paths.append((first_delay + 2.0 + rng.uniform(0.0, 14.0), rng.uniform(0.2, 0.5)))
    return [(d, a * complex(math.cos(p), math.sin(p)))
            for (d, a), p in zip(paths, [rng.uniform(0, 2 * math.pi) for _ in paths])]


def frame(symbol, code, seed, rng, signal=True, cfar=ACQ_CFAR, kind="los"):
    """Templates after 1 to TEMPLATE_MAX symbols of one frame, or None without a detection.

    A signal frame carries the preamble after a random lead of noise over the channel kind
    and is detected by the acquisition model. A noise frame has no preamble and its detection
    is forced on a random slot after the same lead.
    """
    spread, length, sigma = MODES[symbol]
    ppm = rng.uniform(-40.0, 40.0)
    delay = rng.uniform(21.0, 46.0)
    shape = channel_paths(kind, rng)
    lead = 12 * symbol + rng.randrange(4 * symbol)
    config = {"prf": air.PRF_HIGH if spread == 2 else air.PRF_LOW, "code": code, "psr": PSR,
              "sfd": sfd.table_elements(sfd.EXAMPLE_SFD8, 8), "sts_segments": 0,
              "rate": air.RATE_LOW, "payload": None}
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
    return {"templates": np.array(templates), "offset": offsets[0], "offsets": offsets, "ppm": ppm,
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


def check_terms(templates, statistic="pair", position=None):
    """S, k, t_p and E of a candidate check statistic on every template length.

    S is the power of the strongest tap, of the strongest pair or three of adjacent taps, or
    of the strongest two or three taps anywhere, and k the number of taps that it holds. t_p is
    the strongest tap (position "tap") or the stronger tap of the strongest adjacent pair
    (position "pair", the default for the pair statistic).
    """
    power = tap_powers(templates)
    if (position or ("pair" if statistic == "pair" else "tap")) == "pair":
        peak = pair_peak(power)
    else:
        peak = np.argmax(power, axis=-1)
    if statistic == "tap":
        top, taps = power.max(axis=-1), 1
    elif statistic == "pair":
        top, taps = (power[..., :-1] + power[..., 1:]).max(axis=-1), 2
    elif statistic == "triple":
        top, taps = (power[..., :-2] + power[..., 1:-1] + power[..., 2:]).max(axis=-1), 3
    else:
        taps = int(statistic[-1])
        top = np.sort(power, axis=-1)[..., -taps:].sum(axis=-1)
    return top, taps, peak, power.sum(axis=-1)


def ratio(terms, n):
    """(32 - k) S / (E - S) of the template of n symbols, a path when 8 times it reaches F."""
    top, taps, _, energy = terms
    top, energy = top[:, n - 1], energy[:, n - 1]
    rest = np.maximum(energy - top, 1)
    return (32 - taps) * top / rest


def looks(terms, symbols, symbol, factor, spread):
    """Path and centred flags at the first look and at the second one."""
    top, taps, peak, energy = terms
    flags = []
    for n in (symbols, sfd.second_look_count(symbols, symbol)):
        s, e, p = top[:, n - 1], energy[:, n - 1], peak[:, n - 1]
        path = (s > 0) & (8 * (32 - taps) * s >= factor * (e - s))
        centred = (p >= 16 - spread // 2) & (p <= 16 + spread + spread // 2)
        flags.append((path, centred))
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


def terms_of(frames, statistic, position=None):
    return check_terms(np.array([f["templates"] for f in frames]), statistic, position)


def compare(results):
    """Candidate statistics at SYMS 7, each at the lowest FACTOR whose noise templates find no
    more paths at either look than the strongest tap does at FACTOR 104."""
    symbols = sfd.DET_SYMS_DEFAULT
    modes = sorted(results)
    print(f"\nCandidate statistics at SYMS {symbols}, looks at {symbols} and the second look, "
          f"all symbol lengths pooled")
    noise_total = sum(len(results[m]["noise"]) for m in modes)
    limit = 0
    for m in modes:
        limit += found(terms_of(results[m]["noise"], "tap"), symbols, m, OLD_FACTOR,
                       MODES[m][0])[1]
    print(f"  noise templates: {noise_total}, of which the strongest tap at FACTOR "
          f"{OLD_FACTOR} finds a path in {limit}")
    counts = {kind: sum(len(genuine_of(results[m], kind)) for m in modes) for kind in CHANNELS}
    header = "  ".join(f"{kind + ' /' + str(counts[kind]):>16}" for kind in CHANNELS)
    print(f"  {'statistic':>9}  {'FACTOR':>6}  {'noise':>5}  {header}   no path at either look, "
          f"of them with the coarse word {COARSE_MISS:.0f} ppm or more off, weakest margin of the "
          f"others")
    for statistic in STATISTICS:
        noise_terms = {m: terms_of(results[m]["noise"], statistic) for m in modes}
        chosen = 255
        for factor in range(1, 256):
            total = sum(found(noise_terms[m], symbols, m, factor, MODES[m][0])[1] for m in modes)
            if total <= limit:
                chosen = factor
                break
        noise_found = sum(found(noise_terms[m], symbols, m, chosen, MODES[m][0])[1]
                          for m in modes)
        cells = []
        for kind in CHANNELS:
            lost = 0
            missed = 0
            margin = math.inf
            for m in modes:
                frames = genuine_of(results[m], kind)
                if not frames:
                    continue
                terms = terms_of(frames, statistic)
                best = np.maximum(ratio(terms, symbols),
                                  ratio(terms, sfd.second_look_count(symbols, m)))
                miss = np.array([abs(f["coarse_error"]) > COARSE_MISS for f in frames])
                lost += int(np.sum(8 * best < chosen))
                missed += int(np.sum((8 * best < chosen) & miss))
                if np.any(~miss):
                    margin = min(margin, 10 * math.log10(8 * best[~miss].min() / chosen))
            cells.append(f"{lost:4d} {missed:4d} {margin:+6.2f} dB")
        print(f"  {statistic:>9}  {chosen:6d}  {noise_found:5d}  " + "  ".join(
            f"{cell:>16}" for cell in cells))


def placement(results):
    """First looks at the defaults that find a path with t_p more than one tap from the strongest
    path, and re-centres at the first look, for t_p by the pair and by the strongest tap."""
    factor, symbols = sfd.det_fields(0)
    modes = sorted(results)
    print(f"\nt_p at SYMS {symbols}, first looks that find a path: t_p off the strongest path, "
          f"re-centres")
    for statistic, chosen, position in (("tap", OLD_FACTOR, "tap"), ("pair", factor, "tap"),
                                        ("pair", factor, "pair")):
        cells = []
        for kind in CHANNELS:
            off = moved = total = 0
            for m in modes:
                frames = genuine_of(results[m], kind)
                if not frames:
                    continue
                terms = terms_of(frames, statistic, position)
                (path, centred), _ = looks(terms, symbols, m, chosen, MODES[m][0])
                strongest = np.array([f["offset"] for f in frames])
                off += int(np.sum(path & (np.abs(terms[2][:, symbols - 1] - 16 - strongest) > 1)))
                moved += int(np.sum(path & ~centred))
                total += len(frames)
            cells.append(f"{kind} {off} {moved} /{total}")
        print(f"  {statistic:>4} {chosen:3d}, t_p by the {position:>4}: " + ",  ".join(cells))


def report(symbol, results):
    spread = MODES[symbol][0]
    noise = results["noise"]
    print(f"\nN = {symbol}: " + ", ".join(
        f"{len(genuine_of(results, kind))} {kind}" for kind in CHANNELS)
        + f" genuine detections, {len(results['elsewhere'])} detections without a path in the "
        f"peak slot, {len(noise)} forced noise detections")
    if not noise:
        return
    empty = terms_of(noise, "pair")
    print(f"  R = 30 S / (E - S) of the strongest adjacent pair, a path when 8 R >= FACTOR, "
          f"centred when t_p lies in {16 - spread // 2} to {16 + spread + spread // 2}")
    print(f"  {'channel':>9}  {'SYMS':>4}  {'genuine min':>11}  {'0.1 %':>6}  {'1 %':>6}  "
          f"{'median':>6}  {'t_p':>7}  {'noise med':>9}  {'99 %':>6}  {'99.9 %':>6}  {'max':>6}")
    for kind in CHANNELS:
        frames = genuine_of(results, kind)
        if not frames:
            continue
        offsets = np.array([f["offset"] for f in frames])
        real = terms_of(frames, "pair")
        for n in LENGTHS:
            good = ratio(real, n)
            bad = ratio(empty, n)
            peak = real[2][:, n - 1]
            g = [good.min()] + quantiles(good, (0.001, 0.01, 0.5))
            b = quantiles(bad, (0.5, 0.99, 0.999)) + [bad.max()]
            print(f"  {kind:>9}  {n:4d}  {g[0]:11.2f}  {g[1]:6.2f}  {g[2]:6.2f}  {g[3]:6.2f}  "
                  f"{peak.min():3d} {peak.max():3d}  {b[0]:9.2f}  {b[1]:6.2f}  {b[2]:6.2f}  "
                  f"{b[3]:6.2f}")
        print(f"  {kind:>9}  strongest path {offsets.min():+.2f} to {offsets.max():+.2f} "
              f"samples from tap 16")
    print("  verdicts (pass, re-centre) at the first look and at the second, then no path at both")
    defaults = sfd.det_fields(0)
    for kind in CHANNELS:
        frames = genuine_of(results, kind)
        if not frames:
            continue
        real = terms_of(frames, "pair")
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


def run_mode(symbol, frames, seed_name, cfar=ACQ_CFAR, noise_frames=None):
    """Genuine detections of every channel kind, whose peak slot holds a path, the other
    detections of signal frames, and forced noise detections."""
    spread, length, _ = MODES[symbol]
    code = rx.code_elements(code_words(length), length)
    rng = random.Random(f"{seed_name}-{symbol}")
    results = {"genuine": {kind: [] for kind in CHANNELS}, "elsewhere": [], "noise": []}
    index = 0
    for kind in CHANNELS:
        count = frames if kind != "fixed" else max(frames // 4, 1)
        taken = 0
        while taken < count:
            index += 1
            result = frame(symbol, code, 70000 + index, rng, cfar=cfar, kind=kind)
            if result is None:
                continue
            taken += 1
            if any(-spread <= offset <= 2 * spread for offset in result["offsets"]):
                results["genuine"][kind].append(result)
            else:
                results["elsewhere"].append(result)
    while len(results["noise"]) < (noise_frames or frames):
        index += 1
        result = frame(symbol, code, 70000 + index, rng, signal=False)
        if result is not None:
            results["noise"].append(result)
    return results


def main(argv):
    save = None
    loads = []
    factors = {}
    words = []
    noise_frames = None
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
        for symbol in symbols:
            results[symbol] = run_mode(symbol, frames, "det-check",
                                       factors.get(symbol, ACQ_CFAR), noise_frames)
        if save:
            with open(save, "wb") as handle:
                pickle.dump(results, handle)
    for symbol in sorted(results):
        report(symbol, results[symbol])
    compare(results)
    placement(results)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
