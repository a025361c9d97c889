# ============================================================================
# check_rx.py : post-check of the top-level receive bench trace
# ============================================================================

import os
import sys

import numpy as np

from . import air, channel, rx

FIXED = 11
LANE_COLUMNS = 32
ADC_CYCLE = FIXED + LANE_COLUMNS
RFE_FIRST = ADC_CYCLE + 1
RFE_COLUMNS = 18
NCO_FIRST = RFE_FIRST + 2 * RFE_COLUMNS
CLIP_FIRST = NCO_FIRST + 2
CLIP_LAT = 4
TIME_MASK = (1 << 40) - 1


def load(folder):
    header = {}
    rows = []
    with open(os.path.join(folder, "rx_trace.txt")) as trace:
        for line in trace:
            if line.startswith("#"):
                key, _, value = line[1:].strip().partition(" ")
                header[key] = value
            elif line.strip():
                rows.append([int(v) for v in line.split()])
    return header, np.array(rows, dtype=np.int64)


def lanes(row, chain):
    values = row[FIXED + chain * 16:FIXED + chain * 16 + LANE_COLUMNS // 2]
    return [int(v) for v in values[0::2]], [int(v) for v in values[1::2]]


class Report:
    def __init__(self, test, mode, seed):
        self.prefix = f"{test}, mode {mode}, seed {seed}"
        self.errors = []
        self.checks = 0

    def expect(self, cycle, what, expected, seen):
        self.checks += 1
        if expected != seen:
            self.errors.append(f"TEST FAILED: {self.prefix}, cycle {cycle}, {what}: "
                               f"expected {expected}, seen {seen}")


def synthetic_stream(header, count):
    on, start, length, spread, psr = [int(v) for v in header["preamble"].split()]
    stream = np.zeros(count)
    if not on:
        return stream
    code = rx.code_elements(int(header["code"], 16), length)
    symbol = np.zeros(length * spread)
    symbol[::spread] = code
    sfd = air.table_elements([0x0000F473], 8)
    factors = [1] * psr + sfd
    last = min(count, start + len(factors) * len(symbol))
    if last > start:
        index = np.arange(start, last) - start
        stream[start:last] = symbol[index % len(symbol)] * np.array(factors)[index // len(symbol)]
    return stream


def channel_model(header):
    fields = header["channel"].split()
    model = channel.default_channel()
    model["latency"] = int(fields[0])
    model["reference"] = int(fields[1])
    model["ppm"] = float(fields[2])
    model["carrier_ratio"] = float(fields[3])
    model["sigma"] = float(fields[4])
    if int(fields[5]) >= 0:
        model["sigma_step"] = (int(fields[5]), float(fields[6]))
    model["seed"] = int(fields[7])
    model["antenna_phase"] = [float(fields[8]), float(fields[9])]
    model["paths"] = []
    for p in range(8):
        if f"path{p}" in header:
            delay, gain_i, gain_q = [float(v) for v in header[f"path{p}"].split()]
            model["paths"].append((delay, complex(gain_i, gain_q)))
    return model


def check_coarse_timing(header, rows, detection, start_tag, symbol, spread, report):
    """Peak slot against the arrival of code element 0 in the float channel."""
    model = channel_model(header)
    preamble_start = int(header["preamble"].split()[1])
    offset = int(rows[0, 1]) - int(rows[0, ADC_CYCLE])
    peak = 8 * start_tag + detection["peak_sample"] - 8 * offset
    first = channel.arrival(model, preamble_start)
    q = round((peak - first) / symbol)
    error = channel.arrival(model, preamble_start + q * symbol) - peak
    report.checks += 1
    if not -1.0 <= error <= spread + 1.0:
        report.errors.append(f"TEST FAILED: {report.prefix}, coarse peak against the float "
                             f"channel: expected arrival in [-1, {spread + 1}] samples, "
                             f"seen {error:.2f}")


def check_channel(header, rows, report):
    """ADC codes at the port against the float channel and ADC models."""
    model = channel_model(header)
    analog_cycles = rows[:, ADC_CYCLE]
    count = 8 * (int(analog_cycles.max()) + 1)
    analog = channel.render(model, synthetic_stream(header, count), count)
    keep = np.flatnonzero(analog_cycles[4:] >= 0) + 4
    words = rows[keep - 4, 10]
    lane_index = 8 * analog_cycles[keep][:, None] + np.arange(8)[None, :]
    compared = 0
    for c in range(2):
        gain_db = 3.0 * (((words >> (5 * c)) & 31) - rx.AGC_GAIN_RST)
        scale = (10.0 ** (gain_db / 20.0))[:, None]
        block = analog[c][lane_index]
        want_i, want_q = channel.adc(block, gain_db[:, None])
        seen = rows[keep][:, FIXED + 16 * c:FIXED + 16 * c + 16]
        for part, want, value in ((0, want_i, block.real), (1, want_q, block.imag)):
            level = value * scale
            clear = np.abs(level - np.floor(level) - 0.5) > 1e-6
            diff = (want != seen[:, part::2]) & clear
            compared += int(clear.sum())
            report.checks += 1
            if diff.any():
                row, lane = np.argwhere(diff)[0]
                report.errors.append(
                    f"TEST FAILED: {report.prefix}, cycle {int(rows[keep[row], 0])}, ADC code "
                    f"chain {c} lane {lane} {'IQ'[part]} against the float channel: expected "
                    f"{int(want[row, lane])}, seen {int(seen[row, 2 * lane + part])} "
                    f"({int(diff.sum())} codes differ)")
    return compared


def run_front_ends(header, rows):
    agc = int(header["agc_cfg"])
    dc_shift = int(header.get("dc_cfg", "8"))
    units = [rx.FrontEnd(agc & 1, (agc >> 8) & 31, (agc >> 16) & 127, (agc >> 24) & 127,
                         dc_shift) for _ in range(2)]
    outputs = [[], []]
    for row in rows:
        for chain in range(2):
            adc_i, adc_q = lanes(row, chain)
            outputs[chain].append(units[chain].step(
                adc_i, adc_q, rx_start=bool(row[2]), rx_on=bool(row[3]), abort=bool(row[5]),
                frame_end=bool(row[6]), detect=bool(row[7]), phase=int(row[4]),
                nco_load=bool(row[8]), nco_word=int(row[9]) & 0xFFFFFF))
    return units, outputs


def main(folder):
    try:
        header, rows = load(folder)
    except (OSError, ValueError) as error:
        print(f"TEST FAILED: rx trace unreadable: {error}")
        return 1
    test = header.get("test", "?")
    mode = [int(v) for v in header.get("mode", "0 0 0 8 64").split()]
    prf, code_len, chain, combine, cfar = mode
    report = Report(test, f"prf {prf} code {code_len} chain {chain}", header.get("seed", "?"))
    if "end" not in header or len(rows) == 0:
        print(f"TEST FAILED: {report.prefix}, trace empty or cut short")
        return 1

    units, outputs = run_front_ends(header, rows)
    cycles = rows[:, 0]
    if "channel" in header:
        check_channel(header, rows, report)

    # gain word at the port, GAIN_WORD_LAT cycles after each decision
    lag = rx.GAIN_WORD_LAT
    for c in range(2):
        want = np.array([out["gain"] for out in outputs[c][:-lag]])
        seen = (rows[lag:, 10] >> (5 * c)) & 31
        report.checks += 1
        wrong = np.flatnonzero(want != seen)
        if len(wrong):
            index = int(wrong[0]) + lag
            report.errors.append(
                f"TEST FAILED: {report.prefix}, cycle {int(cycles[index])}, afe_gain chain {c}: "
                f"expected {int(want[wrong[0]])}, seen {int(seen[wrong[0]])} "
                f"({len(wrong)} cycles differ)")

    # rfe output stream, RFE_LAT cycles after each port cycle
    lag = rx.RFE_LAT
    if rows.shape[1] >= RFE_FIRST + 2 * RFE_COLUMNS:
        for c in range(2):
            base = RFE_FIRST + c * RFE_COLUMNS
            wrong = []
            for index in range(lag, len(rows)):
                out = outputs[c][index - lag]
                seen_valid = int(rows[index, base])
                if seen_valid != int(out["valid"]):
                    wrong.append((index, "rfe_valid", int(out["valid"]), seen_valid))
                    continue
                if not seen_valid:
                    continue
                if int(rows[index, base + 1]) != int(rows[index - lag, 1]):
                    wrong.append((index, "rfe_cyc", int(rows[index - lag, 1]),
                                  int(rows[index, base + 1])))
                lanes_seen = [int(v) for v in rows[index, base + 2:base + 18]]
                lanes_want = [v for k in range(8) for v in (out["i"][k], out["q"][k])]
                if lanes_seen != lanes_want:
                    wrong.append((index, "rfe_i/rfe_q", lanes_want, lanes_seen))
            report.checks += 1
            if wrong:
                index, what, want, seen = wrong[0]
                report.errors.append(
                    f"TEST FAILED: {report.prefix}, cycle {int(cycles[index])}, {what} chain {c}: "
                    f"expected {want}, seen {seen} ({len(wrong)} cycles differ)")
    else:
        report.errors.append(f"TEST FAILED: {report.prefix}, rfe output columns missing")

    # NCO phase in the port cycle, clip count CLIP_LAT cycles after it
    if rows.shape[1] >= CLIP_FIRST + 2:
        for c in range(2):
            want = np.array([out["nco_phase"] for out in outputs[c]])
            seen = rows[:, NCO_FIRST + c]
            report.checks += 1
            wrong = np.flatnonzero(want != seen)
            if len(wrong):
                index = int(wrong[0])
                report.errors.append(
                    f"TEST FAILED: {report.prefix}, cycle {int(cycles[index])}, rfe_nco_phase "
                    f"chain {c}: expected {int(want[index])}, seen {int(seen[index])} "
                    f"({len(wrong)} cycles differ)")
            want = np.array([out["clips"] for out in outputs[c][:-CLIP_LAT]])
            seen = rows[CLIP_LAT:, CLIP_FIRST + c]
            report.checks += 1
            wrong = np.flatnonzero(want != seen)
            if len(wrong):
                index = int(wrong[0]) + CLIP_LAT
                report.errors.append(
                    f"TEST FAILED: {report.prefix}, cycle {int(cycles[index])}, rfe_clip_cnt "
                    f"chain {c}: expected {int(want[wrong[0]])}, seen {int(seen[wrong[0]])} "
                    f"({len(wrong)} cycles differ)")
    else:
        report.errors.append(f"TEST FAILED: {report.prefix}, NCO and clip columns missing")

    # acquisition on the selected chain
    spread = 2 if prf else 4
    length = 127 if code_len else 31
    code_words = int(header["code"], 16)
    code = rx.code_elements(code_words, length)
    stream = outputs[chain]
    valid = [index for index, out in enumerate(stream) if out["valid"]]
    detection = None
    if valid:
        first = valid[0]
        run = []
        for index in valid:
            if index != first + len(run):
                break
            run.append(stream[index])
        samples_i = [v for out in run for v in out["i"]]
        samples_q = [v for out in run for v in out["q"]]
        steps = [(index + rx.STEP_SAMPLE_LAT - first, stream[index]["step"])
                 for index in range(first, first + len(run)) if stream[index]["step"]]
        acquisition = rx.Acquisition(code, spread, combine, cfar)
        detection, history, _ = acquisition.run(samples_i, samples_q, steps)
        float_detection, _, _ = acquisition.run(samples_i, samples_q, steps, exact=False)
        start_tag = int(rows[first, 1])

        if "detect" in header:
            seen_cycle, seen_time, seen_slot, seen_noise = header["detect"].split()
            if detection is None:
                report.expect(int(seen_cycle), "acq_detect", "no detection", "detection")
            else:
                want_cycle = int(cycles[first + detection["last_cycle"]]) + rx.RFE_LAT \
                    + rx.ACQ_DET_LAT
                want_time = (128 * (8 * start_tag + detection["peak_sample"])) & TIME_MASK
                report.expect(want_cycle, "acq_detect cycle", want_cycle, int(seen_cycle))
                report.expect(want_cycle, "acq_peak_time", want_time, int(seen_time))
                report.expect(want_cycle, "acq_slot", detection["slot"], int(seen_slot))
                report.expect(want_cycle, "acq_noise", detection["noise"], int(seen_noise))
                if "acq_noise" in header:
                    report.expect(want_cycle, "ACQ_NOISE register", detection["noise"],
                                  int(header["acq_noise"]))
                if "channel" in header and int(header["preamble"].split()[0]):
                    check_coarse_timing(header, rows, detection, start_tag,
                                        length * spread, spread, report)
                if float_detection is not None:
                    slots = abs(float_detection["peak_sample"] - detection["peak_sample"])
                    slots = min(slots % (length * spread), -slots % (length * spread))
                    report.checks += 1
                    if slots > spread:
                        report.errors.append(
                            f"TEST FAILED: {report.prefix}, bit-exact peak {detection['peak_sample']} "
                            f"more than one slot from float peak {float_detection['peak_sample']}")
        elif detection is not None and test != "rx_agc_noise":
            report.expect(0, "model detection without a detection at the probe", "none",
                          detection["round"])
        if test == "rx_agc_noise":
            report.expect(0, "model detection in noise only", None,
                          None if detection is None else detection["round"])

    # clip counters and gains at the end of the operation
    if "clip_cnt" in header:
        seen = [int(v) for v in header["clip_cnt"].split()]
        for c in range(2):
            report.expect(int(cycles[-1]), f"CLIP_CNT chain {c}", units[c].clips, seen[c])
    if "agc_stat" in header:
        seen = [int(v) for v in header["agc_stat"].split()]
        for c in range(2):
            report.expect(int(cycles[-1]), f"AGC_STAT gain chain {c}", units[c].gain, seen[c])

    for line in report.errors[:20]:
        print(line)
    steps = sum(1 for c in range(2) for out in outputs[c] if out["step"])
    print(f"{test}: {len(rows)} cycles, {report.checks} checks, model steps {steps}, "
          f"model detection {None if detection is None else detection['round']}")
    if report.errors or report.checks == 0:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else os.environ.get("OUT", ".")))
