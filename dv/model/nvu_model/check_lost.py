# ============================================================================
# check_lost.py : one lost frame against the model, stage by stage
# ============================================================================

import cmath
import math
import os
import sys

from . import air, cfo, check_data, check_e2e, check_sfd, coding, ranging, rx, sfd

TAG = check_e2e.TAG
PATH_TAPS = range(-16, 16)


class Stages:
    def __init__(self, label):
        self.label = label
        self.failures = []

    def expect(self, stage, what, expected, seen):
        if expected != seen:
            self.failures.append(f"{self.label}, {stage}, {what}: model {expected}, "
                                 f"design {seen}")


def truth_ppm(folder, label):
    with open(os.path.join(folder, "e2e_trace.txt")) as handle:
        for line in handle:
            words = line.split()
            if words[:3] == ["#channel", label, str(1 - TAG)]:
                return float(words[words.index("ppm") + 1])
    return None


# ----------------------------------------------------------------------------
# Acquisition
# ----------------------------------------------------------------------------

def acquisition(trace, devices, stages, run, length, spread):
    """Model detection on the traced ADC samples against the design's detection."""
    rows = trace["adc"].get(TAG)
    if not rows or not rows[0][0] <= run["detect"] <= rows[-1][0]:
        if trace.get("adc_label") == run["label"]:
            stages.failures.append(f"{run['label']}: ADC samples of the frame not traced")
        else:
            print("acquisition: no ADC samples of the frame in the trace (run with +adcframe)")
        return
    config = trace["config"]
    code = rx.code_elements(trace["code"], length)
    stream = ranging.front_end_samples(rows, int(config["chain"]),
                                       loads=check_e2e.nco_loads(trace, TAG))
    first, samples_i, samples_q = stream
    cfar = int(config.get("acq_cfar", check_e2e.ACQ_CFAR))
    detection, history, _ = rx.Acquisition(code, spread, int(config["acq_m"]), cfar).run(
        samples_i, samples_q)
    seen = [(cycle, values[1]) for cycle, _, kind, values, _ in devices[TAG].events
            if kind == "detect" and values[0] == rx.PH_RX_HUNT
            and rows[0][0] <= cycle <= rows[-1][0]]
    if detection is None:
        stages.expect("acquisition", "detection", "none", seen[:1])
        return
    cycle = first + detection["last_cycle"] + rx.RFE_LAT + rx.ACQ_DET_LAT
    peak = ranging.wrap(ranging.UNITS_PER_CYCLE * first
                        + ranging.UNITS_PER_SAMPLE * detection["peak_sample"])
    stages.expect("acquisition", "detection (cycle, acq_peak_time)", (cycle, peak),
                  seen[0] if seen else None)

    # the slot that the later rounds agree on holds the path
    later = [record["slot"] for record in history if record["round"] > detection["round"]]
    path_slot = max(set(later), key=later.count) if later else None
    print(f"acquisition: detection in cycle {cycle} by round {detection['round']}, slot "
          f"{detection['slot']}, path slot of the later rounds {path_slot}")
    for record in history[:detection["round"] + 2]:
        ratio = "-" if not record["noise"] else \
            f"{length * int(record['peak']) / int(record['noise']):.3f}"
        print(f"  round {record['round']}: slot {record['slot']}, peak over noise {ratio} "
              f"against CFAR {cfar / 16:.3f}{', detection' if record['detect'] else ''}")


# ----------------------------------------------------------------------------
# Coarse word, loop and SFD
# ----------------------------------------------------------------------------

def run_of(devices, label):
    return next((run for run in check_sfd.runs_of(devices[TAG]) if run["label"] == label), None)


def coarse(trace, devices, stages, run, symbol, psr, ppm):
    """Coarse word of the frame, its error and the path power inside the DIFF taps."""
    count = cfo.coarse_symbols(symbol, psr)
    projections = trace["projections"].get(TAG, [])
    diffs = [row for row in projections if row[0] > run["detect"] and not row[1]][:count]
    loads = [(row[0], row[2]) for row in trace["commands"].get(TAG, []) if row[1]]
    before = [word for at, word in loads if at <= run["detect"]]
    if len(diffs) < count or not before:
        stages.failures.append(f"{run['label']}: DIFF projections or NCO word before the "
                               f"detection not traced")
        return
    total_i = sum(row[2] for row in diffs)
    total_q = sum(row[3] for row in diffs)
    word = cfo.coarse_word(before[-1], total_i, total_q, symbol, psr)
    _, magnitude = cfo.cordic(total_i + count // 2, total_q + count // 2)
    load_cycle = diffs[-1][0] + check_e2e.COARSE_LOAD_CYCLES
    seen = [w % cfo.NCO_MOD for at, w in loads if at == load_cycle]
    stages.expect("coarse word", f"load in cycle {load_cycle}", word, seen[0] if seen else None)
    error = cfo.signed(word - cfo.word_for_ppm(ppm), 24) / cfo.word_for_ppm(1.0)
    print(f"coarse word: D {total_i} {total_q} over {count} DIFF projections, CORDIC magnitude "
          f"{magnitude}, word {cfo.signed(word, 24)}, {error:+.1f} ppm from the true offset "
          f"{ppm:+.3f} ppm")

    # power of the path per window tap, with the noise floor removed
    windows = [w[1] for w in check_sfd.Replay(devices[TAG], run).windows() if w[1] is not None]
    power = [sum(abs(w[t]) ** 2 for w in windows) for t in range(check_sfd.WINDOW_TAPS)]
    floor = sorted(power)[len(power) // 2]
    signal = [max(p - floor, 0.0) for p in power]
    inside = sum(signal[sfd.DIFF_LO:sfd.DIFF_HI + 1]) / max(sum(signal), 1.0)
    strongest = sorted(range(len(signal)), key=lambda t: -signal[t])[:2]
    print(f"  strongest window taps {sorted(strongest)}, {100 * inside:.0f} % of the power above "
          f"the floor in the DIFF taps {sfd.DIFF_LO} to {sfd.DIFF_HI}")


def loop(folder, stages, label, symbol, psr):
    """Loop loads of the offset tracker model on the traced projections."""
    frame = next((f for f in check_e2e.traced_frames(folder) if f["label"] == label), None)
    result = check_e2e.loop_at_sfd(frame, symbol, psr) if frame else None
    if result is None:
        stages.failures.append(f"{label}: loop inputs not traced")
        return
    expected = result["expected"]
    last = max(expected, default=result["coarse_at"])
    seen = {cycle: word for cycle, word in frame["loads"] if result["coarse_at"] < cycle <= last}
    for cycle in sorted(set(expected) | set(seen)):
        stages.expect("loop", f"NCO load in cycle {cycle}", expected.get(cycle), seen.get(cycle))
    error = cfo.signed(result["loop_word"] - cfo.word_for_ppm(frame["ppm"]), 24)
    print(f"loop: {result['loop'].updates} updates, F at the last block "
          f"{error / cfo.word_for_ppm(1.0):+.1f} ppm from the true word")


def sfd_symbols(head, devices, stages, run):
    """Ports of nvu_sfd against the tracker model, and the soft values of the SFD symbols."""
    report = check_sfd.Report(head)
    summary = check_sfd.check_run(TAG, devices[TAG], run, report)
    for error in report.errors:
        stages.failures.append(error.replace("TEST FAILED: ", "", 1))
    if summary is None:
        return
    commit = summary["commit"]
    print(f"sfd: {summary['rule']} rule, {summary['preamble ends']} preamble ends, commit "
          f"{'none' if commit is None else f'at template symbol {commit}'}, "
          f"{summary['outcome']}")

    # soft values of the model, 256 y / E per symbol
    replay = check_sfd.Replay(devices[TAG], run)
    tracker = None
    previous = None
    values = []
    for _, taps, end in replay.windows():
        if taps is None:
            break
        if tracker is None and not replay.coarse_seen(end + check_sfd.MODE_CYC):
            previous = taps
            continue
        if tracker is None:
            tracker = sfd.Tracker(replay.table, replay.count, replay.config,
                                  previous or [0j] * check_sfd.WINDOW_TAPS, det=replay.det,
                                  symbol=replay.symbol)
            if previous is None:
                tracker.taps = 0
        projection = tracker.project(taps)
        energy = tracker.energy
        outcome = tracker.step(taps)
        values.append((256 * tracker.values[-1] / energy if energy else 0.0,
                       math.degrees(cmath.phase(projection)) if projection else 0.0))
        if outcome is not None:
            break
    if tracker is None or tracker.committed is None:
        return
    shown = values[tracker.committed:tracker.committed + tracker.count]
    print("  SFD symbols (element, 256 y / E, projection angle in degrees): " + ", ".join(
        f"{e:+d} {v:.0f} {a:.0f}" for e, (v, a) in zip(tracker.elements, shown)))


# ----------------------------------------------------------------------------
# PHR
# ----------------------------------------------------------------------------

def data(folder, stages, label):
    """Data receiver stages, and the path in the PHR against the rake fingers."""
    frames, sent = check_data.read_stage_trace(os.path.join(folder, "e2e_trace.txt"))
    frame = next((f for f in frames if f["label"] == label), None)
    if frame is None:
        print("phr: no data receiver record of the frame (run with +demtrace)")
        return
    failures = []
    summary = dict.fromkeys(["phr", "phr_err", "pay", "pay_err", "coded", "coded_wrong",
                             "erased", "rs_fixed", "rs_failed"], 0)
    check_data.check_frame_stages(frame, sent, failures, summary)
    stages.failures.extend(failures)

    # coherent PHR burst sum per finger offset, modulation removed with the bits sent
    config = check_data.frame_config(sent[label])
    confirms = [s for s in frame["start"] if s[1]] or frame["start"]
    rmarker = confirms[0][3]
    segments = frame["start"][0][7]
    sts = 0 if segments == 0 else (4 if segments == 3 else segments) * check_data.STS_SEGMENT \
        + check_data.STS_GAP
    slips = [(8 * tag + lane, direction) for tag, _, direction, lane in frame["slips"]
             if 8 * tag + lane > rmarker >> 7]
    chips = air.BURST_CHIPS[(config["prf"], air.RATE_LOW)]
    samples = air.SYMBOL_SAMPLES[air.RATE_LOW]
    z = coding.scrambler(coding.scrambler_seed(config["code"]), 40000)
    positions, polarities = coding.conv_encode(
        air.phr_bits(len(config["payload"] or b""), config["rate"]))
    sums = {}
    others = 0.0
    for offset in PATH_TAPS:
        total = 0j
        start = (rmarker >> 7) + sts
        for j in range(air.PHR_SYMBOLS):
            q = j * chips
            hop = int(z[q]) if air.HOP_POSITIONS[config["prf"]] == 2 else 0
            reference = 1 - 2 * z[q:q + chips].astype(int)
            bins = []
            for position in (0, 1):
                first = check_data.burst_start(start + position * samples // 2 + hop * chips,
                                               slips)
                value = 0j
                for i in range(chips):
                    sample = check_data.stream_sample(frame["samples"], first + i + offset)
                    if sample is not None:
                        value += int(reference[i]) * complex(*sample)
                bins.append(value)
            sent_bin = int(positions[j])
            total += bins[sent_bin] * (-1 if polarities[j] else 1)
            others += abs(bins[1 - sent_bin]) ** 2
            start += samples
        sums[offset] = total / air.PHR_SYMBOLS
    noise = others / (air.PHR_SYMBOLS * len(sums)) / air.PHR_SYMBOLS
    offsets, weights = check_data.rake_fingers(frame["template"])
    combined = abs(sum(complex(w_i, -w_q) * sums[d]
                       for d, (w_i, w_q) in zip(offsets, weights))) ** 2 / (
        noise * sum(w_i * w_i + w_q * w_q for w_i, w_q in weights))
    matched = sum(max(abs(v) ** 2 - noise, 0.0) for v in sums.values()) / noise
    strongest = max(sums, key=lambda d: abs(sums[d]))
    print(f"phr: fingers at offsets {offsets}, the PHR path strongest at offset {strongest}, "
          f"fingers {10 * math.log10(max(combined, 1e-9) / max(matched, 1e-9)):+.1f} dB against "
          f"fingers matched to the PHR")


def main(folder, label):
    try:
        trace = check_e2e.load(folder)
        sfd_head, devices = check_sfd.load(folder)
    except (OSError, ValueError, KeyError, IndexError) as error:
        print(f"TEST FAILED: trace unreadable in {folder}: {error}")
        return 1
    spread, length, symbol, psr = check_e2e.frame_mode(trace["head"])
    ppm = truth_ppm(folder, label)
    stages = Stages(label)
    if ppm is None or TAG not in devices:
        print(f"TEST FAILED: {label} not in the trace")
        return 1

    run = run_of(devices, label)
    if run is None:
        print(f"TEST FAILED: {label}, no detection in RX_HUNT in the trace")
        return 1
    acquisition(trace, devices, stages, run, length, spread)
    coarse(trace, devices, stages, run, symbol, psr, ppm)
    loop(folder, stages, label, symbol, psr)
    sfd_symbols(sfd_head, devices, stages, run)
    data(folder, stages, label)

    for failure in stages.failures:
        print(f"TEST FAILED: {failure}")
    if stages.failures:
        return 1
    print(f"{label}: every traced stage equal to the model")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: python3 -m nvu_model.check_lost <output folder> <frame label>")
    sys.exit(main(sys.argv[1], sys.argv[2]))
