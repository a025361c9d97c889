# ============================================================================
# check_data.py : STS and data-path end-to-end trace against the model
# ============================================================================

import math
import os
import sys

import numpy as np

from . import air, data, pulse

PRF = {0: air.PRF_LOW, 1: air.PRF_HIGH}
RATE = {0: air.RATE_LOW, 1: air.RATE_HIGH}
EVT_PHR_ERR = 9
EVT_PAY_ERR = 10


# ----------------------------------------------------------------------------
# Trace
# ----------------------------------------------------------------------------

def record(fields):
    """Key-value pairs after '#data <kind> <label>'."""
    values = dict(zip(fields[3::2], fields[4::2]))
    values["label"] = fields[2]
    return values


def read_trace(path):
    trace = {"tx": [], "rx": {}, "adc": {}, "snr": None, "pulses": {0: {}, 1: {}},
             "samples": {0: {}, 1: {}}, "end": False}
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        if kind == "P":
            trace["pulses"][int(fields[1])][int(fields[2])] = int(fields[3])
        elif kind == "A":
            values = [int(v) for v in fields[4:]]
            trace["samples"][int(fields[1])][int(fields[2])] = values
        elif kind == "#data" and len(fields) > 2:
            if fields[1] == "tx":
                trace["tx"].append(record(fields))
            elif fields[1] == "rx":
                trace["rx"][fields[2]] = record(fields)
            elif fields[1] == "adc":
                trace["adc"][fields[2]] = record(fields)
            elif fields[1] == "snr":
                trace["snr"] = dict(zip(fields[2::2], fields[3::2]))
        elif kind == "#end":
            trace["end"] = True
    return trace


def frame_config(tx):
    code_words = int(tx["code"], 16)
    sfd_words = int(tx["sfd"], 16)
    words = [(code_words >> (32 * w)) & 0xFFFFFFFF for w in range(8)]
    config = air.default_config()
    config.update(
        prf=PRF[int(tx["prf"])],
        code=air.table_elements(words, int(tx["lc"])),
        psr=int(tx["psr"]),
        sfd=air.table_elements([sfd_words], int(tx["sfdlen"])),
        sts_segments=int(tx["sts"]),
        sts_key=int(tx["key"], 16),
        sts_iv=int(tx["iv"], 16),
        sts_frame=int(tx["frame"]),
        rate=RATE[int(tx["rate"])],
        payload=None if int(tx["len"]) < 0 else bytes.fromhex(
            "" if tx["payload"] == "-" else tx["payload"]))
    return config


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

def check_pulses(trace, failures):
    """Every dumped frame against the air model, and no pulse outside them."""
    covered = {0: set(), 1: set()}
    for tx in trace["tx"]:
        if tx["dump"] != "1":
            continue
        device = int(tx["dev"])
        stream, rmarker = air.frame(frame_config(tx))
        first = int(tx["rmarker"]) - rmarker
        expected = {first + int(n): int(stream[n]) for n in np.flatnonzero(stream)}
        seen = {n: v for n, v in trace["pulses"][device].items()
                if first <= n < first + len(stream)}
        covered[device].update(seen)
        missing = sorted(set(expected) - set(seen))
        extra = sorted(set(seen) - set(expected))
        wrong = sorted(n for n in set(seen) & set(expected) if seen[n] != expected[n])
        if missing or extra or wrong:
            where = (missing + extra + wrong)[0]
            failures.append(f"{tx['label']}: pulses against the air model, {len(missing)} "
                            f"missing, {len(extra)} extra, {len(wrong)} of wrong polarity, "
                            f"first at frame sample {where - first} (RMARKER {rmarker})")
        print(f"{tx['label']}: {len(expected)} pulses expected, {len(seen)} sent")
    for device, pulses in trace["pulses"].items():
        stray = sorted(set(pulses) - covered[device])
        if stray:
            failures.append(f"device {device}: {len(stray)} pulses outside the dumped frames, "
                            f"first at sample {stray[0]}")


def adc_samples(trace, device, chain):
    cycles = sorted(trace["samples"][device])
    if not cycles:
        return None, 0
    first = cycles[0]
    samples = np.zeros(8 * (cycles[-1] - first + 1), dtype=complex)
    for cycle in cycles:
        values = trace["samples"][device][cycle]
        lanes = np.array(values).reshape(16, 2)[8 * chain:8 * chain + 8]
        samples[8 * (cycle - first):8 * (cycle - first) + 8] = lanes[:, 0] + 1j * lanes[:, 1]
    return samples, 8 * first


def check_bursts(trace, failures):
    """Outcome of a frame hit by a noise burst against the float receiver on the
    same ADC samples."""
    transmitted = {tx["label"]: tx for tx in trace["tx"]}
    for label, adc in trace["adc"].items():
        if label not in transmitted or label not in trace["rx"]:
            failures.append(f"{label}: burst frame without its TX or RX record")
            continue
        tx = transmitted[label]
        rx = trace["rx"][label]
        chain = int(adc["chain"])
        samples, first = adc_samples(trace, 1, chain)
        if samples is None:
            failures.append(f"{label}: no ADC samples dumped")
            continue
        arrival = float(adc["phr_arrival"]) - first
        start = int(math.floor(arrival))
        fraction = arrival - start
        offsets = np.arange(1 - pulse.SPAN, pulse.SPAN + 1)
        angle = float(adc["phase"]) + float(adc[f"antenna{chain}"])
        taps = float(adc["gain"]) * np.exp(1j * angle) * pulse.pulse(offsets - fraction)
        outcome = data.receive(samples, start + int(offsets[0]), frame_config(tx), taps)

        events = int(rx["events"], 16)
        phr_error = bool(events >> EVT_PHR_ERR & 1)
        pay_error = bool(events >> EVT_PAY_ERR & 1)
        model_phr_error = not outcome["phr"]["crc_ok"]
        payload = outcome["payload"]
        model_pay_error = (payload is not None
                           and (payload["rs_failed"] or not payload["crc_ok"]))
        print(f"{label}: model PHR error {model_phr_error}, payload error {model_pay_error}, "
              f"RS corrections {payload and payload['rs_counts']}; design PHR_ERR "
              f"{phr_error}, PAY_ERR {pay_error}")
        intended = {"fix": not model_phr_error and not model_pay_error
                           and any(payload["rs_counts"]),
                    "fail": not model_phr_error and model_pay_error,
                    "phr": model_phr_error}
        if not intended.get(label, True):
            failures.append(f"{label}: the burst did not give the intended case in the model")
        if model_phr_error != phr_error:
            failures.append(f"{label}: PHR_ERR {phr_error}, model {model_phr_error}")
        elif not model_phr_error and model_pay_error != pay_error:
            failures.append(f"{label}: PAY_ERR {pay_error}, model {model_pay_error}")
        elif not model_phr_error and not model_pay_error:
            if rx["octets"] != tx["payload"]:
                failures.append(f"{label}: RX buffer differs from the corrected payload")


def check_reference_snr(trace, failures):
    """The float receiver decodes the same payload without error at the SNR of
    the run, which is the condition the design is held to."""
    snr = trace["snr"]
    if snr is None or float(snr["sigma"]) < 4.0:
        return
    amplitude = float(snr["amplitude"])
    sigma = float(snr["sigma"])
    for tx in trace["tx"]:
        config = frame_config(tx)
        if config["payload"] is None:
            continue
        outcome = data.reference_link(config, amplitude, sigma, 5.37,
                                      np.random.default_rng(len(config["payload"])))
        payload = outcome["payload"]
        good = (outcome["phr"]["crc_ok"] and payload is not None
                and payload["octets"] == config["payload"] and not any(payload["rs_counts"]))
        print(f"{tx['label']}: float reference at {data.snr_db(amplitude, sigma):.1f} dB "
              f"per-sample SNR (amplitude {amplitude}, sigma {sigma}): "
              f"{'no error' if good else 'errors'}")
        if not good:
            failures.append(f"{tx['label']}: the float reference does not decode without "
                            f"error at this SNR, so the test point is invalid")
        break


def main(out):
    path = os.path.join(out, "e2e_trace.txt")
    trace = read_trace(path)
    failures = []
    if not trace["end"]:
        failures.append("trace has no #end line")
    if not trace["tx"]:
        failures.append("no transmitted frame in the trace")
    check_pulses(trace, failures)
    check_bursts(trace, failures)
    check_reference_snr(trace, failures)
    for failure in failures:
        print(f"FAIL {failure}")
    print("check_data: " + ("PASS" if not failures else f"{len(failures)} failures"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else os.environ.get("OUT", ".")))
