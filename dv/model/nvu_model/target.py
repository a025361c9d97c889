# ============================================================================
# target.py : accuracy figures over the target-run shards
# ============================================================================

import math
import os
import sys
import time

import numpy as np

from . import check_e2e, fp, seq

UNIT_PS = 1e12 / (128 * 499.2e6)
TAG = 1

# Default CFO_CFG.SCALE of 19231 x 2^-22 ppm per NCO word LSB
LOOP_PPM_PER_LSB = 19231 / 2 ** 22

# Requirements targets
TS_RMS_PS = 40.0
TS_BIAS_PS = 20.0
FLOAT_SHARE = 0.99
FLOAT_LSB = 2
PDOA_RMS_DEG = 3.0
PPM_RMS = 0.1
LATENCY_CYCLES = 2496
FRAMES = 400

EVENT_NAMES = ((1, "RX_DONE"), (2, "DETECT"), (3, "SFD"), (4, "PTO"), (5, "SFDTO"), (6, "FTO"),
               (7, "SFD_FAIL"), (14, "TS_READY"), (16, "CIR_PUB"))

# Test condition, from each frame's noise and accumulation count
PNR_DB = 30.0
PNR_TOLERANCE_DB = 0.1
ADC_ROUNDING = 1.0 / 12.0
BINS_PPM = (-40, -30, -20, -10, 0, 10, 20, 30, 40)
BIN_HALF_WIDTH = 5.0

# The test runner stops a post-check after 600 s, so the wait for the other
# shards gives up first and reports them
WAIT_SECONDS = 540


def read_shard(path):
    """(setup, outcomes, frame records, lost records) of one shard trace, or None while it is
    incomplete."""
    frames = []
    outcomes = []
    lost = []
    setup = None
    with open(path) as handle:
        if "#end" not in handle.read():
            return None
    trace = check_e2e.load(os.path.dirname(path))
    received = {record["label"]: record for record in trace["rx"] if record.get("done") == "1"}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "#target":
                record = {"frame": int(words[1])}
                for key, value in zip(words[2::2], words[3::2]):
                    record[key] = float(value)
                frames.append(record)
            elif words[0] == "#target_rx":
                outcome = {"frame": int(words[1])}
                for key, value in zip(words[2::2], words[3::2]):
                    outcome[key] = int(value)
                outcomes.append(outcome)
            elif words[0] == "#target_lost":
                record = {"frame": int(words[1])}
                for key, value in zip(words[2::2], words[3::2]):
                    record[key] = float(value)
                lost.append(record)
            elif words[0] == "#target_setup":
                setup = {key: float(value) for key, value in zip(words[1::2], words[2::2])}
    for record in frames:
        agreement(trace, received.get(f"target{record['frame']}"), record)
    for record in lost:
        sfd_residuals(trace, setup, record)
    return setup, outcomes, frames, lost


def crashed(folder):
    """True when the shard's simulation ended without closing its trace."""
    log = os.path.join(folder, "sim.log")
    if not os.path.exists(log):
        return False
    with open(log, errors="replace") as handle:
        text = handle.read()
    return "%Fatal" in text or "%Error" in text or "Segmentation" in text


def agreement(trace, received, record):
    """Float-model and bit-exact figures of one frame from its CIR taps."""
    record["float_ok"] = math.nan
    record["exact_ok"] = math.nan
    if received is None or trace["config"] is None:
        return
    symbol = (2 if int(trace["head"].get("prf", 0)) else 4) * (
        127 if int(trace["head"].get("code", 0)) else 31)
    # a frame without both chains' taps counts against the bit-exact share
    if check_e2e.missing_taps(trace, received["label"]) is not None:
        record["exact_ok"] = 0.0
        return
    model = check_e2e.model_first_path(trace, received, symbol)
    if model is None:
        record["exact_ok"] = 0.0
        return
    result, span, scale, cirs = model
    register = seq.index_register(result["fp_index"])
    record["exact_ok"] = float(result["fp_index"] == received["fp"]["fp_index"]
                               and register == int(received["fp_index"])
                               and result["pdoa"] == int(received["pdoa"]))
    if result.get("lobe") is None:
        return
    lobe_tap = int(received["peak_tap"]) - fp.WINDOW_PRE + result["lobe"]
    position, _ = fp.refine_float(cirs, lobe_tap, span, carrier=fp.carrier_ratio(scale))
    record["float_ok"] = float(abs(int(received["fp_index"]) - 128 * position) <= FLOAT_LSB)


def sample_difference(a, b):
    """a - b for sample times modulo 2^33, as the CIR commands carry them."""
    return (a - b + (1 << 32)) % (1 << 33) - (1 << 32)


def sfd_residuals(trace, setup, record):
    """Drift of each SFD symbol since the accumulation start, after the traced slips.

    The accumulation start and the slips come from the trace monitors of the
    tag (K and F records) within the frame's cycles. The SFD symbols are placed
    back from the true RMARKER arrival at the ADC port. The residual is in
    samples, positive when the signal lies later than the receive timing.
    """
    record["residuals"] = []
    record["loop_ppm"] = math.nan
    if setup is None:
        return
    first, last = int(record["first_cycle"]), int(record["last_cycle"])
    symbol = int(setup["symbol"])
    sfd = int(setup["sfd"])
    starts = sorted(row for row in trace["cir_commands"].get(TAG, set())
                    if row[2] and first <= row[0] <= last)
    if not starts:
        return
    acc_sample = starts[0][3]
    rmarker = record["arrival"] / 128.0
    rate = record["ppm"] * 1e-6
    commands = [row for row in trace["commands"].get(TAG, []) if first <= row[0] <= last]
    for j in range(sfd):
        middle = rmarker - (sfd - j) * symbol + symbol / 2.0
        elapsed = sample_difference(middle, acc_sample)
        net = sum((-1 if row[4] else 1) for row in commands
                  if row[3] and 0 < sample_difference(8 * row[0], acc_sample) <= elapsed)
        record["residuals"].append(-rate * elapsed - net)
    loads = [row for row in commands if row[1] and 8 * row[0] <= rmarker]
    if loads:
        record["loop_ppm"] = loads[-1][2] * LOOP_PPM_PER_LSB


def wait_for_shards(folders, binary):
    """Wait until every shard trace is complete and no older than the bench."""
    deadline = time.time() + WAIT_SECONDS
    built = os.path.getmtime(binary) if os.path.exists(binary) else 0.0
    pending = list(folders)
    shards = {}
    broken = []
    while pending and time.time() < deadline:
        for folder in list(pending):
            path = os.path.join(folder, "e2e_trace.txt")
            if os.path.exists(path) and os.path.getmtime(path) >= built:
                result = read_shard(path)
                if result is not None:
                    shards[folder] = result
                    pending.remove(folder)
                elif crashed(folder):
                    broken.append(folder)
                    pending.remove(folder)
        if pending:
            time.sleep(2)
    return shards, pending, broken


def wrap_turns(value):
    return (value + 0.5) % 1.0 - 0.5


def frame_pnr(frame, setup):
    """Accumulated-CIR PNR of one frame in dB from its noise and ACC_COUNT."""
    sigma = math.sqrt(frame["sigma"] ** 2 + ADC_ROUNDING)
    return 20 * math.log10(setup["amplitude"] * math.sqrt(setup["weight"] * frame["acc"] / 2.0)
                           / sigma)


def in_bin(ppm, centre):
    """Bins of 10 ppm, each closed below and open above, the outer ones closed at 40 ppm."""
    low, high = centre - BIN_HALF_WIDTH, centre + BIN_HALF_WIDTH
    return (ppm >= low) & ((ppm < high) | ((centre == BINS_PPM[-1]) & (ppm <= high)))


def figures(frames):
    errors_ps = np.array([f["error"] for f in frames]) * UNIT_PS
    ppm = np.array([f["ppm"] for f in frames])
    pdoa_error = np.array([wrap_turns(f["pdoa"] / 65536.0 - f["pdoa_truth"]) for f in frames])
    ppm_error = np.array([f["cfo_ppm"] / 65536.0 - f["ppm"] for f in frames])
    float_share = np.array([f["float_ok"] for f in frames])
    exact_share = np.array([f["exact_ok"] for f in frames])
    latencies = [int(f.get("latency", -1)) for f in frames]
    result = {
        "frames": len(frames),
        "float_share": float(np.nanmean(float_share)) if np.any(~np.isnan(float_share)) else math.nan,
        "float_count": int(np.sum(~np.isnan(float_share))),
        "exact_share": float(np.nanmean(exact_share)) if np.any(~np.isnan(exact_share)) else math.nan,
        "ts_rms_ps": float(np.sqrt(np.mean(errors_ps ** 2))),
        "ts_bias_ps": float(np.mean(errors_ps)),
        "pdoa_rms_deg": float(np.sqrt(np.mean((360.0 * pdoa_error) ** 2))),
        "ppm_rms": float(np.sqrt(np.mean(ppm_error ** 2))),
        "acc_mean": float(np.mean([f["acc"] for f in frames])),
        "latency_worst": max(latencies),
        "latency_missing": sum(1 for value in latencies if value < 0),
        "bins": [],
    }
    for centre in BINS_PPM:
        chosen = in_bin(ppm, centre)
        if np.any(chosen):
            result["bins"].append((centre, int(np.sum(chosen)), float(np.mean(errors_ps[chosen]))))
        else:
            result["bins"].append((centre, 0, math.nan))
    return result


def counts(outcomes):
    return {
        "sent": len(outcomes),
        "detected": sum(o["detect"] for o in outcomes),
        "confirmed": sum(o["sfd"] for o in outcomes),
        "received": sum(o["done"] for o in outcomes),
    }


def report_lost(lost):
    """One block per lost frame with what the ports, registers and monitors showed."""
    for shard, record in lost:
        events = int(record["events"])
        names = [name for bit, name in EVENT_NAMES if events >> bit & 1]
        print(f"lost frame {shard}/{record['frame']}: offset {record['ppm']:+.3f} ppm, "
              f"fractional delay {record['fraction']:.3f}, events {' '.join(names)}, "
              f"ACC_COUNT {int(record['acc'])} (skipped {int(record['skipped'])}), "
              f"SLIPS {int(record['slips'])}, CFO_PPM {record['cfo_ppm'] / 65536.0:+.3f}, "
              f"loop word at the SFD {record['loop_ppm']:+.3f} ppm")
        if record["residuals"]:
            print("    drift since the accumulation start at SFD symbols 0 to "
                  f"{len(record['residuals']) - 1} (samples): "
                  + " ".join(f"{value:+.3f}" for value in record["residuals"]))
        else:
            print("    accumulation start not traced")


def summary(folders, binary):
    shards, pending, broken = wait_for_shards(folders, binary)
    failures = []
    for folder in pending:
        failures.append(f"shard {os.path.basename(folder)} did not complete in {WAIT_SECONDS} s")
    for folder in broken:
        failures.append(f"shard {os.path.basename(folder)} stopped without closing its trace")
    frames = []
    outcomes = []
    lost = []
    for folder in sorted(shards):
        setup, shard_outcomes, records, shard_lost = shards[folder]
        outcomes.extend(shard_outcomes)
        for record in records:
            record["pnr_db"] = (frame_pnr(record, setup) if setup and "sigma" in record
                                else math.nan)
        frames.extend(records)
        lost.extend((os.path.basename(folder), record) for record in shard_lost)
    tally = counts(outcomes)
    print(f"target run: {tally['sent']} frames sent, {tally['detected']} detected, "
          f"{tally['confirmed']} with SFD, {tally['received']} received")
    report_lost(lost)
    if not frames:
        for line in failures + ["no received frame"]:
            print(f"TEST FAILED: target summary: {line}")
        return 1

    measured = figures(frames)
    pnr_values = [f["pnr_db"] for f in frames]
    pnr_db = float(np.mean(pnr_values)) if pnr_values else math.nan
    if any(math.isnan(value) for value in pnr_values):
        failures.append("a frame record without its noise setting")
    latency = ("not seen" if measured["latency_missing"]
               else f"{measured['latency_worst']} cycles")

    rows = [
        ("accumulated-CIR PNR (condition)", f"{pnr_db:.2f} dB",
         f"{PNR_DB:.0f} +- {PNR_TOLERANCE_DB} dB", abs(pnr_db - PNR_DB) <= PNR_TOLERANCE_DB),
        ("frames received", f"{tally['received']}", f"{FRAMES}", tally["received"] >= FRAMES),
        ("first-path RMS error", f"{measured['ts_rms_ps']:.1f} ps", f"<= {TS_RMS_PS:.0f} ps",
         measured["ts_rms_ps"] <= TS_RMS_PS),
        ("first-path bias", f"{measured['ts_bias_ps']:+.1f} ps", f"|bias| <= {TS_BIAS_PS:.0f} ps",
         abs(measured["ts_bias_ps"]) <= TS_BIAS_PS),
        ("within 2 LSB of the float model", f"{100 * measured['float_share']:.1f} %",
         f">= {100 * FLOAT_SHARE:.0f} %", measured["float_share"] >= FLOAT_SHARE
         and measured["float_count"] == measured["frames"]),
        ("PDoA RMS error", f"{measured['pdoa_rms_deg']:.2f} deg", f"<= {PDOA_RMS_DEG:.0f} deg",
         measured["pdoa_rms_deg"] <= PDOA_RMS_DEG),
        ("clock-offset RMS error", f"{measured['ppm_rms']:.3f} ppm", f"<= {PPM_RMS} ppm",
         measured["ppm_rms"] <= PPM_RMS),
        ("TS_READY after the last STS pulse", latency, f"<= {LATENCY_CYCLES} cycles",
         not measured["latency_missing"] and measured["latency_worst"] <= LATENCY_CYCLES),
    ]
    for centre, count, bias in measured["bins"]:
        ok = count > 0 and abs(bias) <= TS_BIAS_PS
        rows.append((f"bias at {centre:+d} ppm ({count} frames)", f"{bias:+.1f} ps",
                     f"|bias| <= {TS_BIAS_PS:.0f} ps", ok))

    print(f"figures over {measured['frames']} received frames, mean accumulation "
          f"{measured['acc_mean']:.1f} symbols, FP_INDEX and PDOA bit-exact with the model in "
          f"{100 * measured['exact_share']:.1f} %")
    print(f"{'figure':36s} {'measured':>14s} {'target':>16s}  result")
    for name, value, target, ok in rows:
        print(f"{name:36s} {value:>14s} {target:>16s}  {'pass' if ok else 'MISS'}")
        if not ok:
            failures.append(f"{name}: {value}, target {target}")
    for line in failures:
        print(f"TEST FAILED: target summary: {line}")
    if failures:
        return 1
    print("TEST PASSED")
    return 0


def report(folder):
    """Figures of one run without judging them, for modes that have no target."""
    result = read_shard(os.path.join(folder, "e2e_trace.txt"))
    if result is not None:
        report_lost((os.path.basename(os.path.normpath(folder)), record) for record in result[3])
    if result is None or not result[2]:
        print(f"TEST FAILED: target report: no complete trace with received frames in {folder}")
        return 1
    tally = counts(result[1])
    measured = figures(result[2])
    print(f"{os.path.basename(os.path.normpath(folder))}: {tally['sent']} frames sent, "
          f"{tally['detected']} detected, {tally['confirmed']} with SFD, "
          f"{tally['received']} received, first-path RMS {measured['ts_rms_ps']:.1f} ps, "
          f"bias {measured['ts_bias_ps']:+.1f} ps, PDoA RMS {measured['pdoa_rms_deg']:.2f} deg, "
          f"clock-offset RMS {measured['ppm_rms']:.3f} ppm, worst TS_READY latency "
          f"{measured['latency_worst']} cycles, mean accumulation {measured['acc_mean']:.1f} "
          f"symbols")
    return 0


def main(argv):
    if len(argv) > 2 and argv[1] == "--report":
        return report(argv[2])
    if len(argv) != 4 or not argv[3].isdigit():
        print("TEST FAILED: usage: target <own folder> <shard prefix> <shard count> "
              "| --report <folder>")
        return 1
    parent = os.path.dirname(os.path.normpath(argv[1]))
    folders = [os.path.join(parent, f"{argv[2]}{index}") for index in range(int(argv[3]))]
    binary = os.path.join(os.path.dirname(parent), "nvu_tb_e2e", "Vnvu_tb_e2e")
    return summary(folders, binary)


if __name__ == "__main__":
    sys.exit(main(sys.argv))
