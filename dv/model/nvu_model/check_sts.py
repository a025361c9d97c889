# ============================================================================
# check_sts.py : nvu_sts unit bench trace against the STS model
# ============================================================================

import os
import sys

import numpy as np

from . import sts

CIR_MAX = 2**23 - 1
CIR_MIN = -2**23


# ----------------------------------------------------------------------------
# Bit-exact STS CIR
# ----------------------------------------------------------------------------

def positions(cycles, rmarker, skip=0):
    """Sample positions of every lane after the slips, cycles as parsed. A slip counts
    only when its first sample lies after the boundary B = rmarker + skip."""
    correction = 0
    out = np.zeros((len(cycles), 8), dtype=np.int64)
    for index, cycle in enumerate(cycles):
        base = 8 * cycle["tag"] - rmarker
        lanes = base + np.arange(8) + correction
        if cycle["slip"]:
            lane = cycle["lane"]
            if lanes[lane] > skip:
                step = 1 if cycle["skip"] else -1
                correction += step
                lanes[lane:] += step
        out[index] = lanes
    return out


def sts_cir(cycles, rmarker, prf, segments, offset, bits, skip=0):
    """Returns taps [64, chains] of I and Q and the saturation flag."""
    spacing = sts.SPACING[prf]
    per_segment = sts.pulses_per_segment(prf)
    place = positions(cycles, rmarker, skip)
    samples_i = np.array([c["i"] for c in cycles], dtype=np.int64)
    samples_q = np.array([c["q"] for c in cycles], dtype=np.int64)
    signs = 1 - 2 * bits.astype(np.int64)

    # terms per input cycle and tap
    count = len(cycles)
    terms_i = np.zeros((count, sts.CIR_TAPS, 2), dtype=np.int64)
    terms_q = np.zeros((count, sts.CIR_TAPS, 2), dtype=np.int64)
    for tap in range(sts.CIR_TAPS):
        r = place - sts.GAP - offset - tap
        segment = np.floor_divide(r, sts.SEGMENT)
        within = r - segment * sts.SEGMENT
        valid = ((r >= 0) & (segment < segments) & (within < sts.ACTIVE)
                 & (within % spacing == 0))
        pulse = np.where(valid, segment * per_segment + within // spacing, 0)
        weight = np.where(valid, signs[np.minimum(pulse, len(signs) - 1)], 0)
        for chain in range(2):
            terms_i[:, tap, chain] = (weight * samples_i[:, chain, :]).sum(axis=1)
            terms_q[:, tap, chain] = (weight * samples_q[:, chain, :]).sum(axis=1)

    # saturating accumulation, one input cycle at a time
    tap_i = np.zeros((sts.CIR_TAPS, 2), dtype=np.int64)
    tap_q = np.zeros((sts.CIR_TAPS, 2), dtype=np.int64)
    saturated = False
    for index in np.flatnonzero(np.any(terms_i, axis=(1, 2)) | np.any(terms_q, axis=(1, 2))):
        for taps, terms in ((tap_i, terms_i), (tap_q, terms_q)):
            total = taps + terms[index]
            clipped = np.clip(total, CIR_MIN, CIR_MAX)
            saturated = saturated or bool(np.any(clipped != total))
            taps[:] = clipped
    return tap_i, tap_q, saturated


# ----------------------------------------------------------------------------
# Trace
# ----------------------------------------------------------------------------

def read_trace(path):
    config = {}
    sections = []
    keystream = None
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "#test":
            config["test"] = fields[1]
        elif fields[0] == "#config":
            values = dict(zip(fields[1::2], fields[2::2]))
            config |= {"prf": int(values["prf"]), "segments": int(values["segs"]),
                      "offset": int(values["offset"]), "frame": int(values["frame"]),
                      "key": int(values["key"], 16), "iv": int(values["iv"], 16)}
        elif fields[0] == "K":
            keystream = np.array([int(c) for c in fields[1]] if len(fields) > 1 else [],
                                 dtype=np.uint8)
        elif fields[0] == "#rx":
            values = dict(zip(fields[1::2], fields[2::2]))
            sections.append({"rmarker": int(values["rmarker"]),
                             "skip": int(values.get("skip", 0)), "cycles": [], "out": [],
                             "sat": None, "aborted": False})
        elif fields[0] == "S":
            values = [int(v) for v in fields[1:]]
            lanes = np.array(values[4:]).reshape(2, 8, 2)
            sections[-1]["cycles"].append({"tag": values[0], "slip": values[1],
                                           "skip": values[2], "lane": values[3],
                                           "i": lanes[:, :, 0], "q": lanes[:, :, 1]})
        elif fields[0] == "O":
            sections[-1]["out"].append([int(v) for v in fields[1:]])
        elif fields[0] == "#sat" and sections:
            sections[-1]["sat"] = int(fields[1])
        elif fields[0] == "#aborted":
            sections[-1]["aborted"] = True
    return config, keystream, sections


def main(out):
    path = os.path.join(out, "sts_trace.txt")
    config, keystream, sections = read_trace(path)
    failures = []
    if "key" not in config:
        failures.append("no #config line")
        config = {}
        keystream = None
    if keystream is None:
        failures.append("no keystream line")
    else:
        expected = sts.keystream(config["key"], config["iv"], config["frame"], len(keystream))
        wrong = np.flatnonzero(expected != keystream)
        if len(keystream) != config["segments"] * sts.pulses_per_segment(config["prf"]):
            failures.append(f"keystream length {len(keystream)}")
        if len(wrong):
            failures.append(f"keystream bit {wrong[0]} of {len(keystream)} differs from AES-CTR")
        print(f"keystream: {len(keystream)} bits against AES-CTR, {len(wrong)} wrong")

    bits = None
    saturated = False
    if config:
        bits = sts.keystream(config["key"], config["iv"], config["frame"],
                             config["segments"] * sts.pulses_per_segment(config["prf"]))
    for number, section in enumerate(sections):
        if section["aborted"]:
            if section["out"]:
                failures.append(f"section {number}: taps streamed after an abort")
            continue
        tap_i, tap_q, saturated = sts_cir(section["cycles"], section["rmarker"], config["prf"],
                                          config["segments"], config["offset"], bits,
                                          section["skip"])
        seen = {row[0]: row[1:] for row in section["out"]}
        if sorted(seen) != list(range(sts.CIR_TAPS)):
            failures.append(f"section {number}: streamed taps {sorted(seen)[:8]}...")
            continue
        mismatches = [t for t in range(sts.CIR_TAPS)
                      if seen[t] != [tap_i[t, 0], tap_q[t, 0], tap_i[t, 1], tap_q[t, 1]]]
        for t in mismatches[:5]:
            failures.append(f"section {number} tap {t}: expected "
                            f"{[tap_i[t, 0], tap_q[t, 0], tap_i[t, 1], tap_q[t, 1]]}, "
                            f"seen {seen[t]}")
        if section["sat"] is None or section["sat"] != int(saturated):
            failures.append(f"section {number}: sts_sat expected {int(saturated)}, "
                            f"seen {section['sat']}")
        peak = int(np.argmax(np.abs(tap_i[:, 0] + 1j * tap_q[:, 0])))
        print(f"section {number}: {len(section['cycles'])} cycles, {len(mismatches)} taps "
              f"differ, model peak tap {peak}, saturated {saturated}")

    complete = [s for s in sections if not s["aborted"] and s["out"]]
    if config.get("test") in ("cir", "sat", "abort") and not complete:
        failures.append("no complete STS CIR in the trace")
    if config.get("test") == "sat" and complete and not saturated:
        failures.append("the saturation test did not reach saturation in the model")

    for failure in failures:
        print(f"FAIL {failure}")
    print("check_sts: " + ("PASS" if not failures else f"{len(failures)} failures"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else os.environ.get("OUT", ".")))
