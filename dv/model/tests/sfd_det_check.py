#!/usr/bin/env python3
# ============================================================================
# sfd_det_check.py : template peaks against noise for the detection check
# ============================================================================
"""Usage: python3 dv/model/tests/sfd_det_check.py [frames] [N ...] [--cfar N=FACTOR ...]
                                                  [--save FILE] [--load FILE ...]

Frames at the accumulated-CIR PNR of the figure runs (30 dB) go from the channel through the
front end, acquisition, DIFF projections, coarse word and fine loop of the model, and the template
of the tracking windows is kept after each of its first 16 symbols. The acquisition runs at the
bench's CFAR factor of 0x1A unless --cfar gives one for a symbol length (ACQ_CFG format, hex). Noise frames run the same
chain on noise alone with the detection forced on a random slot. For each template length the
script prints the strongest tap against the template energy and against the taps away from it,
over the genuine detections and over the noise detections, and where the strongest tap lies.
The verdict table takes the second look at 2 SYMS (3 at N = 62 with SYMS 1) after a first look
without a path, and marks the defaults of DET_CFG.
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
LENGTHS = (2, 4, 6, 7, 8, 12, 16)
CHECK_SYMS = (6, 7, 8)
FACTORS = (64, 88, 96, 104, 112, 120, 128)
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
    """channel.render for one antenna and one path, with every pulse placed at once."""
    e = link["ppm"] * 1e-6
    origin = link["latency"] + link["reference"]
    delay, gain = link["paths"][0]
    n = np.arange(count)
    signal = np.zeros(count, dtype=complex)
    marks = np.flatnonzero(stream)
    if len(marks):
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

def frame(symbol, code, seed, rng, signal=True, cfar=ACQ_CFAR):
    """Templates after 1 to TEMPLATE_MAX symbols of one frame, or None without a detection.

    A signal frame carries the preamble after a random lead of noise and is detected by the
    acquisition model. A noise frame has no preamble and its detection is forced on a
    random slot after the same lead.
    """
    spread, length, sigma = MODES[symbol]
    ppm = rng.uniform(-40.0, 40.0)
    delay = rng.uniform(5.0, 30.0)
    phase = rng.uniform(0.0, 2 * math.pi)
    lead = 12 * symbol + rng.randrange(4 * symbol)
    config = {"prf": air.PRF_HIGH if spread == 2 else air.PRF_LOW, "code": code, "psr": PSR,
              "sfd": sfd.table_elements(sfd.EXAMPLE_SFD8, 8), "sts_segments": 0,
              "rate": air.RATE_LOW, "payload": None}
    header = air.shr(config)[:PSR * symbol]
    stream = np.zeros(lead + len(header), dtype=float)
    if signal:
        stream[lead:] = header
    link = channel.default_channel()
    link.update({"paths": [(delay, AMPLITUDE * complex(math.cos(phase), math.sin(phase)))],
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

    # path position in the window, from tap 16
    offset = (arrival - (first_start + 16)) % symbol
    offset = offset - symbol if offset > symbol / 2 else offset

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
    return {"templates": np.array(templates), "offset": offset, "ppm": ppm,
            "coarse_error": coarse_ppm - ppm, "delay": delay, "first_symbol": first_symbol}


def sat24(value):
    return max(min(value, (1 << 23) - 1), -(1 << 23))


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def check_terms(templates):
    """M, t_p and E of the check of the NVU-1 SFD Unit Specification, section 5.4."""
    real = np.rint(templates.real).astype(np.int64)
    imag = np.rint(templates.imag).astype(np.int64)
    power = real * real + imag * imag
    peak = np.argmax(power, axis=-1)
    top = np.take_along_axis(power, peak[..., None], axis=-1)[..., 0]
    return top, peak, power.sum(axis=-1)


def looks(terms, symbols, symbol, factor, spread):
    """Path and centred flags at the first look and at the second one."""
    flags = []
    for n in (symbols, sfd.second_look_count(symbols, symbol)):
        top, peak, energy = (term[:, n - 1] for term in terms)
        path = (top > 0) & (248 * top >= factor * (energy - top))
        flags.append((path, np.abs(peak - 16) <= spread))
    return flags


def verdicts(terms, symbols, symbol, factor, spread):
    """Counts of pass and re-centre (or abandon after one) at the first look, the same at the
    second look, and abandon for no path at both."""
    (path, centred), (again, centred_again) = looks(terms, symbols, symbol, factor, spread)
    second = ~path & again
    return tuple(int(np.sum(flags)) for flags in (path & centred, path & ~centred,
                                                  second & centred_again, second & ~centred_again,
                                                  ~path & ~again))


def quantiles(values, points):
    return [float(np.quantile(values, p)) for p in points]


def report(symbol, genuine, false_detections, noise):
    spread = MODES[symbol][0]
    print(f"\nN = {symbol}: {len(genuine)} genuine detections, {len(false_detections)} "
          f"noise detections in signal frames, {len(noise)} forced noise detections")
    if not genuine or not noise:
        return
    real = check_terms(np.array([f["templates"] for f in genuine]))
    empty = check_terms(np.array([f["templates"] for f in noise]))
    offsets = np.array([f["offset"] for f in genuine])
    coarse = np.array([f["coarse_error"] for f in genuine])
    first = np.array([f["first_symbol"] for f in genuine])
    print(f"  path {offsets.min():+.2f} to {offsets.max():+.2f} samples from tap 16, coarse "
          f"error RMS {math.sqrt(np.mean(coarse ** 2)):.2f} ppm (worst {np.max(np.abs(coarse)):.1f}),"
          f" template from preamble symbol {first.min()} to {first.max()} "
          f"(median {int(np.median(first))})")
    print(f"  R = 31 M / (E - M), a path when 8 R >= FACTOR; centred when t_p lies in "
          f"{16 - spread} to {16 + spread}")
    print(f"  {'SYMS':>4}  {'genuine min':>11}  {'0.1 %':>6}  {'1 %':>6}  {'median':>6}  "
          f"{'t_p':>7}  {'noise med':>9}  {'99 %':>6}  {'99.9 %':>6}  {'max':>6}")
    for n in LENGTHS:
        top, peak, energy = (term[:, n - 1] for term in real)
        good = 31 * top / (energy - top)
        top, _, energy = (term[:, n - 1] for term in empty)
        bad = 31 * top / (energy - top)
        g = [good.min()] + quantiles(good, (0.001, 0.01, 0.5))
        b = quantiles(bad, (0.5, 0.99, 0.999)) + [bad.max()]
        print(f"  {n:4d}  {g[0]:11.2f}  {g[1]:6.2f}  {g[2]:6.2f}  {g[3]:6.2f}  "
              f"{peak.min():3d} {peak.max():3d}  {b[0]:9.2f}  {b[1]:6.2f}  {b[2]:6.2f}  "
              f"{b[3]:6.2f}")
    print("  verdicts (pass, re-centre) at the first look and at the second, then no path at both")
    print(f"  {'SYMS':>4}  {'FACTOR':>6}  {'genuine':>17}  {'second look':>11}  {'abandon':>7}  "
          f"{'noise':>12}  {'second look':>11}")
    defaults = sfd.det_fields(0)
    for n in CHECK_SYMS:
        for factor in FACTORS:
            good = verdicts(real, n, symbol, factor, spread)
            bad = verdicts(empty, n, symbol, factor, spread)
            mark = "  default" if (factor, n) == defaults else ""
            print(f"  {n:4d}  {factor:6d}  {good[0]:5d} {good[1]:4d} /{len(genuine):<5d}  "
                  f"{good[2]:5d} {good[3]:5d}  {good[4]:7d}  {bad[0]:3d} {bad[1]:3d} "
                  f"/{len(noise):<5d}  {bad[2]:5d} {bad[3]:5d}{mark}")


def run_mode(symbol, frames, seed_name, cfar=ACQ_CFAR):
    spread, length, _ = MODES[symbol]
    code = rx.code_elements(code_words(length), length)
    rng = random.Random(f"{seed_name}-{symbol}")
    genuine, false_detections, noise = [], [], []
    index = 0
    while len(genuine) + len(false_detections) < frames:
        index += 1
        result = frame(symbol, code, 70000 + index, rng, cfar=cfar)
        if result is None:
            continue
        if -spread <= result["offset"] <= 2 * spread:
            genuine.append(result)
        else:
            false_detections.append(result)
    while len(noise) < frames:
        index += 1
        result = frame(symbol, code, 70000 + index, rng, signal=False)
        if result is not None:
            noise.append(result)
    return genuine, false_detections, noise


def main(argv):
    save = None
    loads = []
    factors = {}
    words = []
    arguments = iter(argv)
    for word in arguments:
        if word == "--save":
            save = next(arguments)
        elif word == "--load":
            loads.append(next(arguments))
        elif word == "--cfar":
            symbol, factor = next(arguments).split("=")
            factors[int(symbol)] = int(factor, 16)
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
                                       factors.get(symbol, ACQ_CFAR))
        if save:
            with open(save, "wb") as handle:
                pickle.dump(results, handle)
    for symbol in sorted(results):
        report(symbol, *results[symbol])
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
