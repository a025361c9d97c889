# ============================================================================
# check_e2e.py : post-check of the end-to-end ranging bench trace
# ============================================================================

import cmath
import os
import re
import sys

from . import ranging, rx

FP_NOISE = 0x40
FP_PEAK = 0x40
ACQ_CFAR = 0x40
SHAPE_MIN = 0.9


def parse_fields(text):
    """'key value key value ...' into a dict of strings."""
    words = text.split()
    return {words[i]: words[i + 1] for i in range(0, len(words) - 1, 2)}


def load(folder):
    trace = {"head": {}, "code": 0, "links": {}, "paths": {}, "config": None, "rx": [],
             "adc": {}, "cir": {}, "twr": None, "irq": {}, "end": False}
    with open(os.path.join(folder, "e2e_trace.txt")) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#test "):
                words = line.split()
                trace["head"] = parse_fields(" ".join(words[2:]))
                trace["head"]["test"] = words[1]
            elif line.startswith("#code "):
                trace["code"] = int(line.split()[1], 16)
            elif line.startswith("#channel "):
                words = line.split()
                label, src = words[1], int(words[2])
                fields = parse_fields(" ".join(words[3:]))
                trace["links"][(label, src)] = {
                    "latency": int(fields["latency"]), "reference": int(fields["reference"]),
                    "ppm": float(fields["ppm"]), "tx_offset": int(fields["tx_offset"]),
                    "rx_offset": int(fields["rx_offset"]), "sigma": float(fields["sigma"]),
                    "phase": [float(fields["phase0"]), float(fields["phase1"])]}
            elif line.startswith("#path "):
                words = line.split()
                trace["paths"].setdefault(words[1], []).append(
                    (float(words[3]), float(words[4]) * cmath.exp(1j * float(words[5]))))
            elif line.startswith("#config "):
                words = line.split()
                trace["config"] = parse_fields(" ".join(words[2:]))
            elif line.startswith("#rx "):
                label, _, rest = line[4:].partition(" device ")
                fields = parse_fields("device " + rest)
                fields["label"] = label
                trace["rx"].append(fields)
            elif line.startswith("#twr "):
                trace["twr"] = parse_fields(line[5:])
            elif line.startswith("#irq "):
                words = line.split()
                trace["irq"][int(words[1])] = int(words[2])
            elif line.startswith("#end"):
                trace["end"] = True
            elif line.startswith("A "):
                values = [int(v) for v in line.split()[1:]]
                lanes = [(values[3 + 2 * j], values[4 + 2 * j]) for j in range(16)]
                trace["adc"].setdefault(values[0], []).append((values[1], values[2], lanes))
            elif line.startswith("C "):
                words = line.split()
                key = (words[1], int(words[2]))
                trace["cir"].setdefault(key, []).append((int(words[3]), int(words[4]),
                                                         int(words[5])))
    return trace


class Report:
    def __init__(self, head, seed_name):
        self.prefix = (f"{head.get('test', '?')}, mode prf {head.get('prf', '?')} "
                       f"code {head.get('code', '?')} sfd16 {head.get('sfd16', '?')} "
                       f"psr {head.get('psr', '?')}, seed {seed_name}")
        self.errors = []
        self.checks = 0

    def expect(self, what, expected, seen, cycle="-"):
        self.checks += 1
        if expected != seen:
            self.errors.append(f"TEST FAILED: {self.prefix}, cycle {cycle}, {what}: "
                               f"expected {expected}, seen {seen}")

    def within(self, what, expected, seen, tolerance):
        self.checks += 1
        if abs(seen - expected) > tolerance:
            self.errors.append(f"TEST FAILED: {self.prefix}, {what}: expected {expected:.2f} "
                               f"within {tolerance}, seen {seen:.2f}")


def link_for(trace, record):
    """The channel of the link, with the time maps in force for this frame."""
    src = int(record["src"])
    for (label, source), link in trace["links"].items():
        if source == src:
            link = dict(link)
            link["tx_offset"] = int(record["tx_offset"])
            link["rx_offset"] = int(record["rx_offset"])
            return link
    return None


def check_rx_record(trace, record, report):
    if record.get("done") != "1":
        report.expect(f"{record['label']}: frame received (RX_DONE)", "received",
                      f"not received, events 0x{int(record.get('events', 0)):x}")
        return None
    link = link_for(trace, record)
    if link is None:
        report.expect("channel description of the link", "present", "missing")
        return
    tx_rmarker = int(record["tx_rmarker"])
    rx_ts = int(record["rx_ts"])
    rmarker = int(record["rmarker"])
    fp_index = int(record["fp_index"])
    ant_rx = int(record["ant_rx"])
    peak_tap = int(record["peak_tap"])
    label = record["label"]

    # sequencer formula, exact with zero residuals
    report.expect(f"{label}: RX_TS from RMARKER, FP_INDEX and the antenna delay",
                  ranging.rx_timestamp(rmarker, fp_index, peak_tap, ant_rx), rx_ts)

    # float truth, one sample at tap resolution
    expected = ranging.expected_rx_ts(link, tx_rmarker, float(record["delay0"]), ant_rx)
    error = ranging.signed_difference(rx_ts, int(expected)) - (expected - int(expected))
    report.within(f"{label}: RX_TS against the true first path (error in units)", 0.0, error,
                  ranging.TAP_TOLERANCE)
    return link


def check_cir(trace, record, report, symbol, code_len):
    label = record["label"]
    chain = int(trace["config"]["chain"])
    rows = trace["cir"].get((label, chain))
    if not rows:
        return
    rows.sort()
    taps_i = [i for _, i, _ in rows]
    taps_q = [q for _, _, q in rows]
    peak_tap = int(record["peak_tap"])
    if len(rows) != symbol:
        report.expect(f"{label}: CIR taps read back", symbol, len(rows))
        return

    # bit-exact leading-edge search on the published CIR
    result = ranging.first_path(taps_i, taps_q, peak_tap, FP_NOISE, FP_PEAK)
    report.expect(f"{label}: FP_INDEX from the published CIR", result["fp_index"],
                  int(record["fp_index"]))
    report.expect(f"{label}: FP_AMP from the published CIR", result["fp_amp"],
                  int(record["fp_amp"]))
    report.expect(f"{label}: PEAK_AMP from the published CIR", result["peak"],
                  int(record["peak_amp"]))
    report.expect(f"{label}: NOISE from the published CIR", result["noise"],
                  int(record["noise"]))

    # float shape around the peak against the channel; the common phase of
    # the link drops out of the normalized correlation
    paths = next(iter(trace["paths"].values()), [])
    if not paths:
        return
    relative = [(delay - paths[0][0], gain) for delay, gain in paths]
    offset = peak_tap + (float(record["first"]) - int(record["rmarker"])) / ranging.UNITS_PER_SAMPLE
    model = ranging.cir_float(relative, offset, symbol, code_len)
    low = max(peak_tap - ranging.WINDOW_PRE, 0)
    high = min(peak_tap + 8, symbol)
    measured = [complex(i, q) for i, q in zip(taps_i[low:high], taps_q[low:high])]
    match = ranging.shape_match(measured, model[low:high])
    report.checks += 1
    if match < SHAPE_MIN:
        report.errors.append(f"TEST FAILED: {report.prefix}, {label}: CIR shape against the "
                             f"channel: expected correlation >= {SHAPE_MIN}, seen {match:.3f}")
    fp_float = ranging.first_path_float(model, peak_tap, FP_NOISE, FP_PEAK)
    report.within(f"{label}: first-path tap against the float model", fp_float,
                  int(record["fp_index"]) / 128, 1)


def check_adc(trace, record, report, symbol, spread, length, combine):
    device = int(record["device"])
    rows = trace["adc"].get(device)
    if not rows or not any(row[1] for row in rows):
        return
    chain = int(trace["config"]["chain"])
    code = rx.code_elements(trace["code"], length)
    peak_time, detection = ranging.acquisition_peak(rows, chain, code, spread, combine, ACQ_CFAR)
    if peak_time is None:
        report.expect(f"{record['label']}: bit-exact acquisition detects", "detection", "none")
        return
    # the first interrupt after the start is DETECT, one to three cycles after acq_detect
    if device in trace["irq"]:
        first = next(row[0] for row in rows if row[1])
        detect = first + detection["last_cycle"] + rx.RFE_LAT + rx.ACQ_DET_LAT
        report.checks += 1
        if not 1 <= trace["irq"][device] - detect <= 3:
            report.errors.append(
                f"TEST FAILED: {report.prefix}, cycle {detect}, {record['label']}: DETECT "
                f"interrupt after the bit-exact detection (round {detection['round']}): expected "
                f"cycle {detect + 1} to {detect + 3}, seen {trace['irq'][device]}")
    expected = ranging.rmarker_from_peak(peak_time, float(record["strongest"]), symbol, spread)
    report.expect(f"{record['label']}: RMARKER from the bit-exact coarse peak", expected,
                  int(record["rmarker"]))


def main(folder):
    seed_name = os.path.basename(os.path.normpath(folder))
    try:
        trace = load(folder)
    except (OSError, ValueError, KeyError, IndexError) as error:
        print(f"TEST FAILED: e2e trace unreadable in {folder}: {error}")
        return 1
    report = Report(trace["head"], trace["head"].get("seed", seed_name))
    if not trace["end"]:
        print(f"TEST FAILED: {report.prefix}, trace cut short")
        return 1
    if not trace["rx"]:
        print(f"TEST FAILED: {report.prefix}, no received frame to check")
        return 1

    head = trace["head"]
    spread = 2 if int(head.get("prf", 0)) else 4
    length = 127 if int(head.get("code", 0)) else 31
    symbol = spread * length
    if trace["config"] is None:
        print(f"TEST FAILED: {report.prefix}, no configuration record")
        return 1
    combine = int(trace["config"]["acq_m"])

    for record in trace["rx"]:
        link = check_rx_record(trace, record, report)
        if link is not None:
            check_cir(trace, record, report, symbol, length)
    if trace["adc"] and trace["rx"][0].get("done") == "1":
        check_adc(trace, trace["rx"][0], report, symbol, spread, length, combine)

    if trace["twr"]:
        twr = {k: int(v) if re.fullmatch(r"-?\d+", v) else float(v) for k, v in trace["twr"].items()}
        report.expect("round trip from the four timestamps",
                      ranging.round_trip(twr["t1"], twr["t2"], twr["t3"], twr["t4"]), twr["round"])
        report.within("round trip against twice the true delay", twr["expected"], twr["round"],
                      2 * ranging.TAP_TOLERANCE)

    for line in report.errors[:20]:
        print(line)
    print(f"{head.get('test', '?')}: {len(trace['rx'])} frames, {report.checks} checks")
    if report.errors or report.checks == 0:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else os.environ.get("OUT", ".")))
