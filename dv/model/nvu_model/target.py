# ============================================================================
# target.py : accuracy figures over the target-run shards
# ============================================================================

import glob
import math
import os
import sys
import time

import numpy as np

from . import check_e2e, fp

UNIT_PS = 1e12 / (128 * 499.2e6)

# Requirements targets
TS_RMS_PS = 40.0
TS_BIAS_PS = 20.0
FLOAT_SHARE = 0.99
FLOAT_LSB = 2
PDOA_RMS_DEG = 3.0
PPM_RMS = 0.1
LATENCY_CYCLES = 2496
FRAMES = 400

# Test condition, from the noise setting and the mean accumulation count
PNR_DB = 30.0
PNR_TOLERANCE_DB = 0.5
BINS_PPM = (-40, -30, -20, -10, 0, 10, 20, 30, 40)
BIN_HALF_WIDTH = 5.0

# The test runner stops a post-check after 600 s, so the wait for the other
# shards gives up first and reports them
WAIT_SECONDS = 540


def read_shard(path):
    """(setup, outcomes, frame records) of one shard trace, or None while it is incomplete."""
    frames = []
    outcomes = []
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
            elif words[0] == "#target_setup":
                setup = {key: float(value) for key, value in zip(words[1::2], words[2::2])}
    for record in frames:
        agreement(trace, received.get(f"target{record['frame']}"), record)
    return setup, outcomes, frames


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
    result, _, cirs = check_e2e.model_first_path(trace, received, symbol)
    if result is None:
        return
    record["exact_ok"] = float(result["fp_index"] == int(received["fp_index"])
                               and result["pdoa"] == int(received["pdoa"]))
    if result.get("lobe") is None:
        return
    span = check_e2e.expected_span(received, symbol)
    lobe_tap = int(received["peak_tap"]) - fp.WINDOW_PRE + result["lobe"]
    chain = int(trace["config"]["chain"])
    position, _ = fp.refine_float(cirs, chain, lobe_tap, span)
    record["float_ok"] = float(abs(int(received["fp_index"]) - 128 * position) <= FLOAT_LSB)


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
        chosen = np.abs(ppm - centre) <= BIN_HALF_WIDTH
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


def summary(folders, binary):
    shards, pending, broken = wait_for_shards(folders, binary)
    failures = []
    for folder in pending:
        failures.append(f"shard {os.path.basename(folder)} did not complete in {WAIT_SECONDS} s")
    for folder in broken:
        failures.append(f"shard {os.path.basename(folder)} stopped without closing its trace")
    frames = []
    outcomes = []
    setups = []
    for folder in sorted(shards):
        setup, shard_outcomes, records = shards[folder]
        setups.append(setup)
        outcomes.extend(shard_outcomes)
        frames.extend(records)
    tally = counts(outcomes)
    print(f"target run: {tally['sent']} frames sent, {tally['detected']} detected, "
          f"{tally['confirmed']} with SFD, {tally['received']} received")
    if not frames:
        for line in failures + ["no received frame"]:
            print(f"TEST FAILED: target summary: {line}")
        return 1

    measured = figures(frames)
    sigma = setups[0]["sigma"] if setups and setups[0] else math.nan
    weight = setups[0]["weight"] if setups and setups[0] else math.nan
    amplitude = setups[0]["amplitude"] if setups and setups[0] else math.nan
    pnr_db = (10 * math.log10(measured["acc_mean"] * weight / 2.0)
              + 20 * math.log10(amplitude / sigma))
    latency = ("not seen" if measured["latency_missing"]
               else f"{measured['latency_worst']} cycles")

    rows = [
        ("accumulated-CIR PNR (condition)", f"{pnr_db:.1f} dB",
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
