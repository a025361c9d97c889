#!/usr/bin/env python3
# ============================================================================
# cfo_sts_slot.py : offset fit and loop with the path at the slot edge
# ============================================================================

import cmath
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import cfo, pulse  # noqa: E402

# Per-frame bound on CFO_PPM and on F at frame end, NVU-1 Offset Tracker Specification, 7.1
FRAME_BOUND_PPM = 1.0
PPM_PER_WORD = 1.0 / (cfo.CARRIER_RATIO * cfo.NCO_MOD * 1e-6)

# Slot taps of the STS partial sums at 62.4 MHz PRF, STS pulses per partial sum, code weight
SLOT_TAPS = 4
STS_PULSES = 128
CODE_WEIGHT = 126
STS_PARTIAL_SUMS = 32

# Integer scales of the projections and partial sums fed to the bit-exact CORDIC
BLOCK_SCALE = 1 << 14
STS_SCALE = 1 << 20

# Path at the middle of the slot taps, for the control frames
SLOT_MIDDLE = 1.5

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def read_case(path):
    case = {"loads": []}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if words[0] == "load":
                case["loads"].append((int(words[1]), int(words[2])))
            else:
                case[words[0]] = words[1]
    return case


# ----------------------------------------------------------------------------
# Replay of the recorded loop words
# ----------------------------------------------------------------------------

def shift_pair(error, shift_i, shift_p):
    return cfo.round_shift(error, shift_i) + cfo.round_shift(error, shift_p)


def error_interval(target, shift_i, shift_p):
    """Every f whose two rounded shifts add up to target, as (low, high), or None."""
    low, high = -(1 << 20), (1 << 20) - 1
    while low < high:
        middle = (low + high) // 2
        if shift_pair(middle, shift_i, shift_p) >= target:
            high = middle
        else:
            low = middle + 1
    first = low
    low, high = first, (1 << 20) - 1
    while low < high:
        middle = (low + high + 1) // 2
        if shift_pair(middle, shift_i, shift_p) <= target:
            low = middle
        else:
            high = middle - 1
    if shift_pair(first, shift_i, shift_p) != target:
        return None
    return first, low


def angle_of(error_low, error_high, norm):
    """The middle of the angles e whose (e x norm) >>> 16 lies in the error interval."""
    def lowest(error):
        low, high = -32768, 32767
        while low < high:
            middle = (low + high) // 2
            if (middle * norm) >> 16 >= error:
                high = middle
            else:
                low = middle + 1
        return low

    return (lowest(error_low) + lowest(error_high + 1) - 1) // 2


def replay(case):
    """CFO_PPM and F of the recorded frame from its loop words, both in ppm.

    The second load is the coarse word. Every later load is one loop update, whose error f is
    recovered from the change of W with the gear of the update, so F follows exactly and each
    angle to within its rounding. Block loads come 63 or 64 cycles apart, a longer gap being a
    block dropped by the gate, and the STS loads 128 apart after a longer pause. The angle of
    an update leaves the CORDIC three cycles before its load, and the first STS partial sum,
    which sets the reference and loads nothing, 128 cycles before the first STS load.
    """
    loads = case["loads"]
    symbol = int(case["symbol"])
    coarse_cycle, coarse = loads[1]
    coarse = cfo.signed(coarse, 24)
    words = cfo.Words(coarse_cycle - 400, 0)
    for cycle, word in loads[1:]:
        words.load(cycle, word)
    updates = loads[2:]
    sts_first = max(j for j in range(1, len(updates)) if updates[j][0] - updates[j - 1][0] > 300)

    fit = cfo.Fit()
    integral = 0
    template_count = 0
    previous = None
    for index, (cycle, word) in enumerate(updates):
        shift_p, shift_i = cfo.gear_shifts(cfo.gear_of(index))
        target = cfo.signed(word - coarse - integral, 24)
        interval = error_interval(target, shift_i, shift_p)
        if interval is None:
            failures.append(f"replay: load at cycle {cycle} is no loop update")
            return None, None
        integral += cfo.round_shift(interval[0], shift_i)
        if index >= sts_first:
            if index == sts_first:
                fit.add(cfo.SOURCE_STS, cycle - 128 - 3, 0, words)
            angle = angle_of(*interval, cfo.STS_NORM)
            fit.add(cfo.SOURCE_STS, cycle - 3, angle, words)
            continue
        template_count += 1 if previous is None else round((cycle - previous) * 8 / symbol)
        previous = cycle
        angle = angle_of(*interval, cfo.MODES[symbol][1])
        fit.add(cfo.SOURCE_BLOCK, cycle - 3, angle, words,
                cfo.block_weights(min(template_count, cfo.FIT_TEMPLATE_MAX), 1))
    frequency = cfo.signed(coarse + integral, 24)
    return fit.ppm() / 65536.0, frequency * PPM_PER_WORD


# ----------------------------------------------------------------------------
# Model frames
# ----------------------------------------------------------------------------

class Nco:
    """NCO phase in turns at a sample, from the words and their load samples."""

    def __init__(self):
        self.loads = [(0.0, 0)]

    def load(self, sample, word):
        self.loads.append((sample, cfo.signed(word, 24)))

    def phase(self, sample):
        total = 0.0
        for index, (start, word) in enumerate(self.loads):
            stop = self.loads[index + 1][0] if index + 1 < len(self.loads) else math.inf
            if sample <= start:
                break
            total += word * (min(sample, stop) - start)
        return total / cfo.NCO_MOD


def slot_gain(position):
    """Sum of the pulse over the slot taps, for a path at position samples from the first."""
    return sum(float(pulse.pulse(tap - position)) for tap in range(SLOT_TAPS))


def model_frame(ppm, position, accumulated, snr_db, generator, symbol=508, preamble=64):
    """One frame through the bit-exact loop and fit, with a float fit beside.

    Windows carry the carrier phase at their centre and noise at snr_db per symbol, as in
    cfo.frame_float. An STS partial sum carries the pulse summed over the slot taps at the
    path's position and the noise of those taps over 128 pulses. The path moves with the true
    drift from position at the RMARKER, and a slip moves it back by one sample when it lies
    half a sample from its place at the middle of the accumulation, less whole slips. Returns
    the errors of the fixed fit, the float fit and F in ppm, and the smallest and largest slot
    gain.
    """
    size = cfo.MODES[symbol][2]
    frequency = ppm * 1e-6 * cfo.CARRIER_RATIO
    sigma = math.sqrt(10 ** (-snr_db / 10) / 2)
    nco = Nco()
    phase_preamble = generator.uniform(0.0, 1.0)
    detect = preamble - accumulated - 6

    def received(low, high, amplitude, phase, noise):
        centre = 0.5 * (low + high)
        turns = frequency * centre - nco.phase(centre) + phase
        return (amplitude * cmath.exp(2j * math.pi * turns)
                + complex(generator.gauss(0.0, noise), generator.gauss(0.0, noise)))

    # Coarse word
    previous = received(detect * symbol, (detect + 1) * symbol, 1.0, phase_preamble, sigma)
    diff = 0
    for u in range(detect + 1, detect + 5):
        current = received(u * symbol, (u + 1) * symbol, 1.0, phase_preamble, sigma)
        diff += current * previous.conjugate()
        previous = current
    load = (detect + 5) * symbol + cfo.PROJECTION_LAG + cfo.LOAD_LAG
    coarse = cfo.coarse_word(0, int(diff.real * BLOCK_SCALE), int(diff.imag * BLOCK_SCALE),
                             symbol)
    nco.load(load, coarse)
    words = cfo.Words(load // 8 - 200, 0)
    words.load(load // 8, coarse)
    loop = cfo.Loop(coarse)
    fit = cfo.Fit()
    points = []
    first = []

    def take(source, cycle, angle, turns, weights=(0, 0)):
        fit.add(source, cycle, angle, words, weights)
        if not first:
            first.append(cycle)
        theta = words.theta(first[0], cycle) / (1 << 24)
        points.append((source, (cycle - first[0]) / 16.0, theta + turns))

    # Template and projection blocks
    polarities = [1] * preamble + list(cfo.SFD_EXAMPLE)
    u = detect + 5
    while (u + 1) * symbol + cfo.PROJECTION_LAG - 32 < load + 640:
        u += 1
    accumulation_first = u
    template = received(u * symbol, (u + 1) * symbol, polarities[u], phase_preamble, sigma)
    count = 1
    projections = 0
    float_correction = 0.0
    for u in range(u + 1, len(polarities)):
        window = received(u * symbol, (u + 1) * symbol, polarities[u], phase_preamble, sigma)
        projection = template.conjugate() * window
        projections += 1
        template_count = min(projections, cfo.FIT_TEMPLATE_MAX)
        if count < cfo.FIT_TEMPLATE_MAX and u <= preamble:
            template += window
            count += 1
        value = (int(projection.real * BLOCK_SCALE), int(projection.imag * BLOCK_SCALE))
        updates = loop.updates
        word = loop.block([value], symbol)
        if loop.updates == updates:
            continue
        end = ((u + 1) * symbol + cfo.PROJECTION_LAG) // 8
        if value[0] < 0:
            value, projection = (-value[0], -value[1]), -projection
        weight = cfo.template_weight(template_count) / 32768.0
        turns = cmath.phase(projection) / (2 * math.pi)
        take(cfo.SOURCE_BLOCK, end + 19, cfo.cordic_angle(*value), turns + float_correction,
             cfo.block_weights(template_count, size))
        float_correction += turns * weight
        nco.load(8 * (end + 22), word)
        words.load(end + 22, word)

    # STS partial sums over the slot taps
    rmarker = len(polarities) * symbol
    drift = -ppm * 1e-6
    middle = 0.5 * (accumulation_first + preamble + 1) * symbol
    # slips keep the path within half a sample of its place at the middle
    centre = position - ((drift * (rmarker - middle) + 0.5) % 1.0 - 0.5)
    phase_sts = generator.uniform(0.0, 1.0)
    sts_sigma = math.sqrt(SLOT_TAPS * CODE_WEIGHT / STS_PULSES / (2 * 10 ** (snr_db / 10)))
    slips = 0
    gains = []
    reference = None
    for k in range(STS_PARTIAL_SUMS):
        low = rmarker + 512 + 1024 * k
        place = position + drift * (low + 512 - rmarker) - slips
        if place - centre >= 0.5:
            slips += 1
        elif place - centre <= -0.5:
            slips -= 1
        gains.append(slot_gain(position + drift * (low + 512 - rmarker) - slips))
        value = received(low, low + 1024, gains[-1], phase_sts, sts_sigma)
        end = (low + 1024 + cfo.STS_LAG) // 8
        x, y = int(value.real * STS_SCALE), int(value.imag * STS_SCALE)
        angle = cfo.cordic_angle(x, y)
        turns = cmath.phase(value) / (2 * math.pi)
        word = loop.sts(x, y)
        if reference is None:
            reference = (angle, turns)
            take(cfo.SOURCE_STS, end + 19, 0, 0.0)
            continue
        take(cfo.SOURCE_STS, end + 19, cfo.signed(angle - reference[0], 16),
             (turns - reference[1] + 0.5) % 1.0 - 0.5)
        nco.load(8 * (end + 22), word)
        words.load(end + 22, word)

    fixed = fit.ppm() / 65536.0
    slope = cfo.fit_slope_float(points)
    floating = (fit.reference + slope * cfo.NCO_MOD / 128.0) * PPM_PER_WORD
    loop_ppm = cfo.signed(loop.frequency, 24) * PPM_PER_WORD
    return fixed - ppm, floating - ppm, loop_ppm - ppm, min(gains), max(gains)


def model_run(case, position, label):
    """Draws of the case's frame with the path at position; returns the failing draw count."""
    generator = random.Random(f"{case['seed']}-{label}")
    ppm = float(case["ppm"])
    results = [model_frame(ppm, position, int(case["accumulated"]), float(case["snr_db"]),
                           generator, int(case["symbol"]), int(case["preamble"]))
               for _ in range(int(case["draws"]))]
    fixed = [r[0] for r in results]
    floating = [r[1] for r in results]
    loop = [r[2] for r in results]
    over_fit = sum(abs(e) > FRAME_BOUND_PPM for e in fixed)
    over_loop = sum(abs(e) > FRAME_BOUND_PPM for e in loop)
    rms = math.sqrt(sum(e * e for e in fixed) / len(fixed))
    rms_float = math.sqrt(sum(e * e for e in floating) / len(floating))
    rms_loop = math.sqrt(sum(e * e for e in loop) / len(loop))
    print(f"{label}: path at {position:+.3f} samples, slot gain {min(r[3] for r in results):+.2f} "
          f"to {max(r[4] for r in results):+.2f}, {len(results)} draws")
    print(f"  CFO_PPM error RMS {rms:.3f} ppm (float fit {rms_float:.3f}), largest "
          f"{max(abs(e) for e in fixed):.3f}, {over_fit} over {FRAME_BOUND_PPM} ppm")
    print(f"  F error RMS {rms_loop:.3f} ppm, largest {max(abs(e) for e in loop):.3f}, "
          f"{over_loop} over {FRAME_BOUND_PPM} ppm")
    return over_fit, over_loop


def main(path):
    case = read_case(path)
    ppm = float(case["ppm"])

    # Recorded frame
    fitted, frequency = replay(case)
    if fitted is not None:
        print(f"recorded frame: CFO_PPM {fitted:+.4f} ppm, F {frequency:+.4f} ppm, "
              f"true {ppm:+.4f} ppm")
        expect("recorded frame: CFO_PPM within the per-frame bound",
               abs(fitted - ppm) <= FRAME_BOUND_PPM, f"{fitted - ppm:+.4f} ppm off")
        expect("recorded frame: F within the per-frame bound",
               abs(frequency - ppm) <= FRAME_BOUND_PPM, f"{frequency - ppm:+.4f} ppm off")

    # Control: the same frames with the path in the middle of the slot taps
    over_fit, over_loop = model_run(case, SLOT_MIDDLE, "control")
    expect("control frames: CFO_PPM within the per-frame bound", over_fit == 0,
           f"{over_fit} draws over")
    expect("control frames: F within the per-frame bound", over_loop == 0,
           f"{over_loop} draws over")

    # The case's path position
    over_fit, over_loop = model_run(case, float(case["position"]), "case")
    expect("case frames: CFO_PPM within the per-frame bound", over_fit == 0,
           f"{over_fit} of {case['draws']} draws over")
    expect("case frames: F within the per-frame bound", over_loop == 0,
           f"{over_loop} of {case['draws']} draws over")

    for failure in failures:
        print(f"TEST FAILED: cfo_sts_slot: {failure}")
    if failures:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        print("TEST FAILED: usage: cfo_sts_slot.py <case file>")
        sys.exit(1)
    sys.exit(main(sys.argv[1]))
