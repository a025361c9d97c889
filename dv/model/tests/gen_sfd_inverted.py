#!/usr/bin/env python3
# ============================================================================
# gen_sfd_inverted.py : writes the inverted-template SFD cases
# ============================================================================
"""Usage: python3 dv/model/tests/gen_sfd_inverted.py [folder]

Each case is one frame of the 31-chip modes at the accuracy-target level, run
through the model from the channel to the SFD tracker with the NCO loop
closed, and the correlator windows that nvu_sfd captures are written out.
"""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import air, cfo, channel, rx, sfd  # noqa: E402

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

CODE_WORDS = 0x3DF7FD5DDFD575D4
AMPLITUDE = 16.0
PSR = 64
LEAD = 400
TAIL_SYMBOLS = 12
TAIL_WINDOWS = 4
ACQ_M = 4
ACQ_CFAR = 0x1A
# The stored cases were made with the earlier coarse rule of four DIFF projections and a floor
# of 128, which is kept here so that they regenerate unchanged
COARSE_SYMBOLS = 4
COARSE_MIN = 128
SETTLE_CYC = 80
LOAD_CYC = 22
PROJ_CYC = 7
MODE_CYC = 3

# name, PRF flag, offset (ppm), path delay, path phase, noise sigma, noise seed
CASES = [
    ("sfd_inverted_n62", 1, 32.524, 27.064, 5.17734469, 13.5733808, 1),
    ("sfd_inverted_n124", 0, -35.762, 8.545, 5.57946855, 13.5733808, 2),
]


def sat24(value):
    return max(min(value, (1 << 23) - 1), -(1 << 23))


def shifted(projection):
    return sat24(int(projection.real) >> 8), sat24(int(projection.imag) >> 8)


# ----------------------------------------------------------------------------
# Frame
# ----------------------------------------------------------------------------

def adc_samples(prf_high, ppm, delay, phase, sigma, seed, elements):
    """ADC samples of chain 0 and the sample at which the first preamble symbol arrives."""
    code = rx.code_elements(CODE_WORDS, 31)
    config = {"prf": air.PRF_HIGH if prf_high else air.PRF_LOW, "code": code, "psr": PSR,
              "sfd": elements, "sts_segments": 0, "rate": air.RATE_LOW, "payload": None}
    symbol = air.symbol_length(config)
    header = air.shr(config)
    stream = np.zeros(LEAD + len(header) + TAIL_SYMBOLS * symbol, dtype=np.int8)
    stream[LEAD:LEAD + len(header)] = header
    link = channel.default_channel()
    link.update({"paths": [(delay, AMPLITUDE * complex(math.cos(phase), math.sin(phase)))],
                 "ppm": ppm, "sigma": sigma, "seed": seed, "reference": LEAD})
    count = (len(stream) + 200) // 8 * 8
    adc_i, adc_q = channel.adc(channel.render(link, stream, count, antennas=1)[0], 0.0)
    return adc_i, adc_q, link["latency"] + LEAD + delay


def front_end(adc_i, adc_q, loads):
    """Front end over the whole run; loads maps cycles to NCO words."""
    front = rx.FrontEnd(0, 16, 0x60, 0x18, 8)
    out_i = []
    out_q = []
    for cycle in range(len(adc_i) // 8):
        lanes = slice(8 * cycle, 8 * cycle + 8)
        word = loads.get(cycle)
        out = front.step(list(adc_i[lanes]), list(adc_q[lanes]), rx_start=cycle == 0,
                         nco_load=cycle == 0 or word is not None, nco_word=word or 0)
        if cycle:
            out_i.extend(out["i"])
            out_q.extend(out["q"])
    return out_i, out_q


def window_at(samples_i, samples_q, start, code, spread):
    """32 correlator taps from sample start, as nvu_acq gives them."""
    taps_i = np.zeros(32, dtype=np.int64)
    taps_q = np.zeros(32, dtype=np.int64)
    index = np.arange(start, start + 32)
    quantized_i = rx.requantize(samples_i[:start + 32 + 31 * spread])
    quantized_q = rx.requantize(samples_q[:start + 32 + 31 * spread])
    for i, c in enumerate(code):
        if c:
            taps_i += c * quantized_i[index + i * spread]
            taps_q += c * quantized_q[index + i * spread]
    return [complex(int(a), int(b)) for a, b in zip(taps_i, taps_q)]


def run_frame(prf_high, ppm, delay, phase, sigma, seed, table=sfd.EXAMPLE_SFD8, length=8,
              config=sfd.TARGET_SFD_CFG):
    """Windows of one frame with the loop closed; every time is in front-end output cycles.

    A window whose taps start in cycle C gives its projection in cycle C + 4 + 68 + 7 and
    has its template mode chosen in cycle C + 4 + 68 + 3. A load issued in cycle L acts
    on the samples of cycle L + 1 on.
    """
    spread = 2 if prf_high else 4
    symbol = 31 * spread
    block = cfo.MODES[symbol][2]
    code = rx.code_elements(CODE_WORDS, 31)
    elements = sfd.table_elements(table, length)
    adc_i, adc_q, arrival = adc_samples(prf_high, ppm, delay, phase, sigma, seed, elements)

    # detection while the NCO holds NCO_INIT = 0
    samples_i, samples_q = front_end(adc_i, adc_q, {})
    detection, _, _ = rx.Acquisition(code, spread, ACQ_M, ACQ_CFAR).run(samples_i, samples_q)
    if detection is None:
        return None
    detect = detection["last_cycle"] + rx.ACQ_DET_LAT
    k = 1
    while (detection["peak_sample"] - 16 + k * symbol) // 8 < detect - rx.ACQ_CORR_LAT + 2 + k:
        k += 1
    first_start = detection["peak_sample"] - 16 + k * symbol

    # windows in order, the front end rerun after every new load
    loads = {}
    diff = []
    windows = []
    previous = None
    coarse_done = None
    tracker = None
    loop = None
    values = []
    coarse = None
    for u in range(4 * PSR):
        start = first_start + u * symbol
        if start + 32 + 31 * spread >= len(samples_i):
            break
        ready = start // 8 + 4 + rx.ACQ_CORR_LAT + PROJ_CYC
        window = window_at(samples_i, samples_q, start, code, spread)
        frame_symbol = round((start + 16 - arrival) / symbol)

        # DIFF windows and the coarse word
        if coarse_done is None or coarse_done > ready - PROJ_CYC + MODE_CYC:
            if previous is not None and coarse is None:
                diff.append(shifted(sum(t.conjugate() * w for t, w in zip(previous, window))))
                if len(diff) == COARSE_SYMBOLS:
                    total_i = sum(v[0] for v in diff)
                    total_q = sum(v[1] for v in diff)
                    angle, size = cfo.cordic(total_i, total_q)
                    if size < COARSE_MIN:
                        angle = 0
                    word = (angle * cfo.MODES[symbol][0]) >> 16
                    coarse = (total_i, total_q, size, word)
                    loads[ready + LOAD_CYC] = word % cfo.NCO_MOD
                    coarse_done = ready + LOAD_CYC + SETTLE_CYC
                    loop = cfo.Loop(word % cfo.NCO_MOD)
                    samples_i, samples_q = front_end(adc_i, adc_q, loads)
            previous = window
            windows.append((frame_symbol, 0, window))
            continue

        # template windows and the loop until the SFD is decided
        windows.append((frame_symbol, 1, window))
        if tracker is None:
            tracker = sfd.Tracker(table, length, config, previous)
        elif tracker.outcome is None:
            projection = sum(t.conjugate() * w for t, w in zip(tracker.template, window))
            values.append(shifted(projection))
        if tracker.outcome is None:
            tracker.step(window)
            if len(values) == block:
                loads[ready + LOAD_CYC] = loop.block(values, symbol)
                values = []
                samples_i, samples_q = front_end(adc_i, adc_q, loads)
        if frame_symbol >= PSR + length + TAIL_WINDOWS - 1:
            break
    return {"windows": windows, "coarse": coarse, "outcome": tracker.outcome if tracker else None,
            "loads": sorted(loads.items())}


# ----------------------------------------------------------------------------
# Case files
# ----------------------------------------------------------------------------

def write_case(folder, name, prf_high, ppm, delay, phase, sigma, seed):
    frame = run_frame(prf_high, ppm, delay, phase, sigma, seed)
    symbol = 62 if prf_high else 124
    rule = "# " + "=" * 76
    lines = [rule, f"# {name}.txt : correlator windows of a mistimed soft SFD commit", rule,
             "# Generated by python3 dv/model/tests/gen_sfd_inverted.py, do not edit.",
             f"mode symbol {symbol} ppm {ppm} delay {delay} phase {phase} sigma {sigma} "
             f"amplitude {AMPLITUDE} seed {seed}",
             f"sfd table {sfd.EXAMPLE_SFD8:08x} length 8 config {sfd.TARGET_SFD_CFG:08x} "
             f"first {PSR}",
             "coarse d_i {} d_q {} magnitude {} word {}".format(*frame["coarse"]),
             "loads " + " ".join(f"{cycle}:{cfo.signed(word, 24)}"
                                 for cycle, word in frame["loads"])]
    for frame_symbol, template, window in frame["windows"]:
        taps = " ".join(f"{int(t.real)} {int(t.imag)}" for t in window)
        lines.append(f"window {frame_symbol} {template} {taps}")
    with open(os.path.join(folder, f"{name}.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return frame["outcome"]


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    default = os.path.join(here, "..", "..", "tests", "cases")
    folder = sys.argv[1] if len(sys.argv) > 1 else default
    for name, *arguments in CASES:
        print(f"{name}: {write_case(folder, name, *arguments)}")


if __name__ == "__main__":
    main()
