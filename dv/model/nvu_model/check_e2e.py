# ============================================================================
# check_e2e.py : post-check of the end-to-end ranging bench trace
# ============================================================================

import cmath
import copy
import math
import os
import re
import sys

import numpy as np

from . import cfo, cir, fp, ranging, rx, seq, sfd

FP_NOISE = 0x40
FP_PEAK = 0x40
ACQ_CFAR = 0x40
SHAPE_MIN = 0.9


# Symbols of the SFD template, over which the slips are centred
TEMPLATE_SYMBOLS = 64
TAG = 1

DRIFT_FIELDS = ("cycle", "rmarker", "marker_seen", "res_marker", "res_mean", "res_sts", "drift_rx",
                "drift_sts", "template_projections", "sts_parts")
STS_RESULT_FIELDS = ("cycle", "fp_index", "fp_sts_index", "trust", "span", "span_sts", "chain",
                     "peak_tap", "fp_noise", "fp_peak", "sts_segs", "offset", "pnr", "scale")


def parse_fields(text):
    """'key value key value ...' into a dict of strings."""
    words = text.split()
    return {words[i]: words[i + 1] for i in range(0, len(words) - 1, 2)}


def load(folder):
    trace = {"head": {}, "code": 0, "links": {}, "paths": {}, "config": None, "rx": [],
             "adc": {}, "cir": {}, "twr": None, "irq": {}, "rxcfg": None, "commands": {},
             "cir_commands": {}, "cir_reads": {}, "end": False, "frames": {}, "verdicts": {},
             "projections": {}, "sts_taps": {}, "sts_results": {}, "fp_pending": {},
             "fp_of_label": {}, "fp_last": None, "drift": {}, "configs": {}, "markers": []}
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
                trace["configs"][words[1]] = trace["config"]
            elif line.startswith("#frame "):
                words = line.split()
                trace["frames"][words[1]] = parse_fields(" ".join(words[2:]))
            elif line.startswith("#rx "):
                label, _, rest = line[4:].partition(" device ")
                fields = parse_fields("device " + rest)
                fields["label"] = label
                # the fp_done of a frame is traced before its read-back and its record
                fields["fp"] = trace["fp_of_label"].pop(label, None)
                if fields["fp"] is None:
                    fields["fp"] = trace["fp_pending"].pop(int(fields["device"]), None)
                trace["rx"].append(fields)
            elif line.startswith("#twr "):
                trace["twr"] = parse_fields(line[5:])
            elif line.startswith("#rxcfg "):
                trace["rxcfg"] = parse_fields(" ".join(line.split()[2:]))
            elif line.startswith("#cirs "):
                words = line.split()
                fields = parse_fields(" ".join(words[2:]))
                trace["cir_reads"][words[1]] = (int(fields["first"]), int(fields["taps"]))
                if trace["fp_last"] in trace["fp_pending"]:
                    trace["fp_of_label"][words[1]] = trace["fp_pending"].pop(trace["fp_last"])
            elif line.startswith("#adcframe "):
                trace["adc_label"] = line.split()[1]
            elif line.startswith("#marker "):
                words = line.split()
                trace["markers"].append({"label": words[1], **parse_fields(" ".join(words[2:]))})
            elif line.startswith("#irq "):
                words = line.split()
                trace["irq"][int(words[1])] = int(words[2])
            elif line.startswith("#end"):
                trace["end"] = True
            elif line.startswith("A "):
                values = [int(v) for v in line.split()[1:]]
                lanes = [(values[3 + 2 * j], values[4 + 2 * j]) for j in range(16)]
                trace["adc"].setdefault(values[0], []).append((values[1], values[2], lanes))
            elif line.startswith("F "):
                values = [int(v) for v in line.split()[1:]]
                trace["commands"].setdefault(values[0], []).append(tuple(values[1:]))
            elif line.startswith("S "):
                values = [int(v) for v in line.split()[1:11]]
                trace["verdicts"].setdefault(values[0], []).append(tuple(values[1:]))
            elif line.startswith("Q "):
                values = [int(v) for v in line.split()[1:]]
                trace["projections"].setdefault(values[0], []).append(tuple(values[1:]))
            elif line.startswith("ST "):
                values = [int(v) for v in line.split()[1:]]
                taps = trace["sts_taps"].setdefault(values[0], {})
                taps[values[1]] = [fp.signed(v, 24) for v in values[2:6]]
            elif line.startswith("SF "):
                values = [int(v) for v in line.split()[1:]]
                fields = dict(zip(STS_RESULT_FIELDS, values[1:]))
                fields["taps"] = trace["sts_taps"].pop(values[0], {})
                trace["sts_results"].setdefault(values[0], []).append(fields)
                trace["fp_pending"][values[0]] = fields
                trace["fp_last"] = values[0]
            elif line.startswith("FR "):
                values = [int(v) for v in line.split()[1:]]
                trace["drift"].setdefault(values[0], []).append(dict(zip(DRIFT_FIELDS, values[1:])))
            elif line.startswith("K "):
                values = tuple(int(v) for v in line.split()[1:])
                trace["cir_commands"].setdefault(values[0], set()).add(values[1:])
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


def frame_mode(head):
    """Spread, code length, symbol length and preamble length of the traced mode."""
    spread = 2 if int(head.get("prf", 0)) else 4
    length = 127 if int(head.get("code", 0)) else 31
    return spread, length, spread * length, int(head.get("psr", cfo.COARSE_PSR_MIN))


def link_for(trace, record):
    """The channel of the link, with the time maps in force for this frame."""
    src = int(record["src"])
    for (label, source), link in trace["links"].items():
        if source == src:
            link = dict(link)
            link["tx_offset"] = int(record["tx_offset"])
            link["rx_offset"] = int(record["rx_offset"])
            link["hw"] = float(record["hw"])
            link["ppm"] = float(record["ppm"])
            link["tx_shift"] = int(record.get("tx_shift", 0))
            link["rx_shift"] = int(record.get("rx_shift", 0))
            return link
    return None


def check_sts_first_path(trace, report):
    """STS first path and trust of every traced fp_done against the model.

    The agreement of the two arrival times is formed in nvu_seq from the drift
    terms, which this trace does not hold, so it is left to the STS tests.
    Returns the number of fp_done results with STS that were checked.
    """
    checked = 0
    for device, results in trace["sts_results"].items():
        for result in results:
            cycle = result["cycle"]
            if result["sts_segs"] == 0:
                report.expect(f"device {device}: STS results of a frame without STS", (0, 0),
                              (result["fp_sts_index"], result["trust"]), cycle)
                continue
            taps = result["taps"]
            if sorted(taps) != list(range(fp.STS_TAPS)):
                report.expect(f"device {device}: STS taps read before fp_done", fp.STS_TAPS,
                              len(taps), cycle)
                continue
            cirs = [([taps[t][2 * chain] for t in range(fp.STS_TAPS)],
                     [taps[t][2 * chain + 1] for t in range(fp.STS_TAPS)]) for chain in range(2)]
            search = fp.sts_first_path(cirs, result["peak_tap"], result["offset"],
                                       result["fp_noise"], result["fp_peak"], result["span_sts"],
                                       result["scale"])
            trusted, side = fp.sts_trusted(search, result["pnr"])
            figures = (f"peak {search['peak']} at {search['peak_at']}, noise {search['noise']}, "
                       f"edge {search['edge']}, S_side {side}, span {result['span_sts']}")
            report.expect(f"device {device}: fp_sts_index ({figures})", search["fp_sts_index"],
                          result["fp_sts_index"], cycle)
            report.expect(f"device {device}: fp_sts_trust ({figures})", int(trusted),
                          result["trust"], cycle)
            checked += 1
    return checked


# ----------------------------------------------------------------------------
# RMARKER against the strongest path
# ----------------------------------------------------------------------------

PULSE_SPREAD = 1.0
SLIP_MARGIN = 1 / 16
# acq_detect latency, coarse load, settling, CIR start search and the delayed stream, in cycles
REFERENCE_CYCLES = 75 + 22 + 80 + 24 + 96


def rmarker_residual(ppm, symbol, psr, sfd_count, combine):
    """Largest residual at the RMARKER in samples: drift left over by the slips."""
    rate = abs(ppm) * 1e-6
    reference = (combine + cfo.coarse_symbols(symbol, psr) + 3) * symbol + 8 * REFERENCE_CYCLES
    frame = (psr + sfd_count + combine) * symbol
    sawtooth = 2 * rate * reference + 1 + 16 * rate + SLIP_MARGIN
    return SLIP_MARGIN + min(rate * frame, sawtooth)


def rmarker_bounds(trace, record):
    """Lowest and highest RMARKER less the strongest path's arrival, in units."""
    spread, _, symbol, psr = frame_mode(trace["head"])
    sfd_count = 16 if int(trace["head"].get("sfd16", 0)) else 8
    slack = rmarker_residual(float(record["ppm"]), symbol, psr, sfd_count,
                             int(trace["config"]["acq_m"]))
    units = ranging.UNITS_PER_SAMPLE
    return -units * (spread + PULSE_SPREAD + slack), units * (PULSE_SPREAD + slack)


def check_rx_record(trace, record, report, allow_fail=False, any_path=False):
    if record.get("done") != "1" and allow_fail and record.get("failed") == "1":
        report.checks += 1
        return None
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

    # sequencer formula; the residual difference is within two samples
    residual = ranging.signed_difference(
        rx_ts, ranging.rx_timestamp(rmarker, fp_index, peak_tap, ant_rx))
    report.within(f"{label}: RX_TS less RMARKER, FP_INDEX and the antenna delay (residuals)",
                  0.0, residual, 2 * ranging.UNITS_PER_SAMPLE - 1)

    # float truth, one sample at tap resolution
    expected = ranging.expected_rx_ts(link, tx_rmarker, float(record["delay0"]), ant_rx)
    error = ranging.signed_difference(rx_ts, int(expected)) - (expected - int(expected))
    report.within(f"{label}: RX_TS against the true first path at antenna 0 (error in units)",
                  0.0, error, ranging.TAP_TOLERANCE)

    if "strongest" in record and trace["config"] is not None:
        low, high = rmarker_bounds(trace, record)
        strongest = float(record["strongest"])
        distance = ranging.signed_difference(rmarker, int(strongest)) \
            - (strongest - int(strongest))
        report.checks += 1
        if not any_path and not low <= distance <= high:
            report.errors.append(f"TEST FAILED: {report.prefix}, {label}: RMARKER against the "
                                 f"strongest path: expected {low:.1f} to {high:.1f} units, "
                                 f"seen {distance:.1f}")
        # any path of the frame's channel, with comparable paths
        if any_path:
            shifts = [ranging.UNITS_PER_SAMPLE * (delay - float(record["delay_strong"]))
                      for delay, _ in trace["paths"].get(label, [])]
            if not shifts:
                report.errors.append(f"TEST FAILED: {report.prefix}, {label}: channel paths "
                                     f"of the frame: expected present, seen missing")
            elif not any(low <= distance - shift <= high for shift in shifts):
                report.errors.append(f"TEST FAILED: {report.prefix}, {label}: RMARKER against "
                                     f"every path of the channel: expected {low:.1f} to "
                                     f"{high:.1f} units from one of them, seen "
                                     f"{distance:.1f} from the strongest")
    return link


# ----------------------------------------------------------------------------
# Timestamp drift term
# ----------------------------------------------------------------------------

def accumulated_cycles(record, elements, symbol):
    """Delayed cycles of a contiguous accumulation and their CIR weights, and the RMARKER cycle.

    The window ends with the preamble-end symbol j0 of the SFD. The CIR symbol
    whose boundary arrives PEAK_TAP samples into it is symbol j0, and the
    RMARKER follows S - j0 symbol boundaries later. A cycle that holds a
    symbol start counts to the new symbol.
    """
    first_end = next((j for j, e in enumerate(elements[:-1]) if e != 1), None)
    if first_end is None:
        return None
    element = elements[first_end]
    count = int(record["acc"]) + 1 - element
    marker = int(record["rmarker"]) // ranging.UNITS_PER_SAMPLE
    last_start = marker - (len(elements) - first_end) * symbol - int(record["peak_tap"])
    start = last_start - (count - 1) * symbol
    end = last_start + symbol
    cycles = []
    weights = []
    for cycle in range(start // 8, (end - 1) // 8 + 1):
        last = 8 * cycle + 7
        cycles.append(cycle)
        weights.append(element if last_start <= last < end else 1)
    return cycles, weights, marker // 8


def traced_drift(trace, record):
    """The drift line of the frame's device whose RMARKER is the record's, or None."""
    entries = [entry for entry in trace["drift"].get(int(record["device"]), [])
               if entry["rmarker"] == int(record["rmarker"])]
    return entries[-1] if entries else None


def slope_absent(config, drift, symbol):
    """Why the offset fit of the frame cannot have a slope, or None when it can.

    A slope needs two points in one source. Source 0 has at most one point
    per whole block of B template projections, whatever the magnitude gate
    drops, and source 1 one per STS partial sum, so fewer than 2 B template
    projections and at most one partial sum leave no slope. The counts are
    taken at the ports from the detection to the drift terms. A frame with
    more may still lose its slope to the gate and is then checked as fitted.
    """
    if int(config.get("hold", 0)):
        return "HOLD"
    if drift is None:
        return None
    block = cfo.MODES[symbol][2]
    if drift["template_projections"] < 2 * block and drift["sts_parts"] <= 1:
        return (f"{drift['template_projections']} template projections in blocks of {block}, "
                f"{drift['sts_parts']} STS partial sums")
    return None


def term_in_record(record, term, peak_tap):
    """RX_TS less the sequencer formula without the term, and its tolerance."""
    traced = record.get("fp")
    if traced is None:
        # a whole number of units passes the single rounding unchanged
        return term / 8, 0 if term % 8 == 0 else 1
    index = traced["fp_index"]
    return (seq.round_to_unit(seq.arrival_offset(index, term, peak_tap))
            - seq.index_register(index) + ranging.UNITS_PER_SAMPLE * peak_tap), 0


def check_drift_fallback(record, report, config, drift, reason):
    """RX_TS drift term of a frame without a fit slope, from the residuals of F.

    CFO_PPM is then P of F at the frame end, and the term is
    sat(8 (r_m - cfo_res_mean)), both from the traced ports.
    """
    label = record["label"]
    if drift is None or not drift["marker_seen"]:
        report.expect(f"{label}: residual at the RMARKER and cfo_res_mean traced for the drift "
                      f"fallback ({reason})", "traced", "missing")
        return "fallback"
    scale = int(config.get("scale", 0)) or cfo.SCALE_DEFAULT
    report.expect(f"{label}: CFO_PPM is P of CFO_NCO in a frame without a fit slope ({reason})",
                  cfo.ppm_fixed(int(record["cfo_nco"]), scale), int(record["cfo_ppm"]))
    term = cfo.drift_fallback(drift["res_marker"], drift["res_mean"])
    report.expect(f"{label}: cfo_drift_rx is 8 (r_m - cfo_res_mean) with r_m "
                  f"{drift['res_marker']} and cfo_res_mean {drift['res_mean']} ({reason})",
                  term, drift["drift_rx"])
    expected, tolerance = term_in_record(record, term, int(record["peak_tap"]))
    where = "single rounding of the traced fp_index" if record.get("fp") else "1/1024 sample over 8"
    report.within(f"{label}: RX_TS drift term against the residual fallback of a frame without "
                  f"a fit slope ({reason}, {where})", expected, int(record["residual"]),
                  tolerance)
    return "fallback"


def check_drift_term(trace, record, report, symbol):
    """RX_TS drift term against the fitted offset over the accumulation geometry.

    The term is RX_TS less the sequencer formula without it. A frame whose fit
    cannot have a slope goes to the residual fallback instead. The window and
    the RMARKER follow from ACC_COUNT, the SFD table and PEAK_TAP, so a frame
    whose skipped symbols are more than the SFD symbols frozen after the
    preamble end, which means a gap in the window, is left out; the rate comes
    from CFO_PPM, which the fit gives. With the frame's traced fp_index the
    single rounding is modelled and one unit covers a cycle of window
    placement. Without it the term at 1/1024 sample is divided by 8.
    Slip times are not in the record. The slips are centred on the residual
    range of the template's first symbols, so over an accumulation of at most
    TEMPLATE_SYMBOLS symbols below 35 ppm the drift stays under the sample that
    a slip inside the window needs, every slip lies before or after the window
    and moves the term by a whole sample, up to the number of slips of the
    frame. Longer accumulations and faster frames with slips are left out, and
    the unit test cfo_unit_drift holds slips inside the window bit-exact.
    """
    label = record["label"]
    if record.get("done") != "1":
        return None
    config = trace["configs"].get(label, trace["config"])
    ports = traced_drift(trace, record)
    if ports is None:
        report.expect(f"{label}: drift terms and their inputs traced at the ports of nvu_cfo",
                      "traced", "missing")
    reason = slope_absent(config, ports, symbol)
    if reason is not None:
        return check_drift_fallback(record, report, config, ports, reason)

    setup = trace["frames"].get(label)
    slips = int(record.get("slips", 0))
    if (setup is None
            or (slips and (abs(float(record.get("ppm", 0.0))) >= 35.0
                           or int(record["acc"]) > TEMPLATE_SYMBOLS))):
        return None
    sfd_count = 16 if int(trace["head"].get("sfd16", 0)) else 8
    elements = sfd_elements(int(setup["sfd"], 16), sfd_count)
    geometry = accumulated_cycles(record, elements, symbol)
    if geometry is None:
        return None
    first_end = next(j for j, e in enumerate(elements[:-1]) if e != 1)
    if int(record.get("skipped", 0)) > sfd_count - 1 - first_end:
        return None
    cycles, weights, rmarker = geometry
    sets = cfo.DriftSets(cycles[0], {})
    for cycle, weight in zip(cycles, weights):
        sets.accumulate(cycle, weight)
    drift, _ = sets.terms(int(record["cfo_ppm"]), rmarker)
    seen = int(record["residual"])
    peak_tap = int(record["peak_tap"])
    traced = record.get("fp")

    # a REPEAT (positive count) after the window and before the RMARKER takes a sample
    step = -seq.INDEX_UNITS_PER_TAP if slips > 0 else seq.INDEX_UNITS_PER_TAP
    candidates = []
    for term in (drift + step * k for k in range(abs(slips) + 1)):
        if traced is None:
            candidates.append(term / 8)
        else:
            index = traced["fp_index"]
            candidates.append(seq.round_to_unit(seq.arrival_offset(index, term, peak_tap))
                              - seq.index_register(index) + ranging.UNITS_PER_SAMPLE * peak_tap)
    nearest = min(candidates, key=lambda value: abs(value - seen))
    where = "single rounding of the traced fp_index" if traced else "1/1024 sample over 8"
    report.within(f"{label}: RX_TS drift term against CFO_PPM over the accumulation "
                  f"({sum(weights)} weighted cycles, RMARKER {rmarker - cycles[0]} cycles after "
                  f"the first, {slips} slips in the frame, {where})", nearest, seen, 1)
    return "fitted"


def check_markers(trace, report):
    """sfd_rmarker at the confirm against the slip rule of the RMARKER, for every frame
    whose nearest slip arrived between commit and confirm. Returns the frames per
    geometry that the bench named."""
    kinds = {}
    for entry in trace["markers"]:
        kind = entry["kind"]
        kinds[kind] = kinds.get(kind, 0) + 1
        prior = int(entry["before"])
        if prior < 0 or kind in ("none", "no_confirm", "before_commit"):
            continue
        step = -1 if int(entry["skip"]) else 1
        slip = int(entry["slip"])
        marker, skip = sfd.marker_after_slip(prior, False, slip, step)
        report.expect(f"{entry['label']}: sfd_rmarker at the confirm after the slip at {slip} "
                      f"({kind})", marker, int(entry["marker"]))
        named = "at_marker" in kind
        report.expect(f"{entry['label']}: geometry at_marker exactly when a SKIP or REPEAT hits "
                      f"the RMARKER sample", sfd.sample_offset(slip, prior) == 0, named)
        if skip:
            boundary = sfd.slip_boundary(marker, skip)
            report.expect(f"{entry['label']}: slip boundary B of the SKIP at the RMARKER",
                          slip, boundary)
    return kinds


def cir_taps(trace, label, chain, symbol):
    """Taps of one chain as read back, zero where not read, or None."""
    rows = trace["cir"].get((label, chain))
    if not rows:
        return None
    taps_i = [0] * symbol
    taps_q = [0] * symbol
    for tap, value_i, value_q in rows:
        taps_i[tap] = value_i
        taps_q[tap] = value_q
    return taps_i, taps_q


def missing_taps(trace, label):
    """What a frame's read-back lacks for the two-chain first path, or None when complete.

    The bench announces every read-back with its tap range. Taps of a chain
    that were never read would enter the model as zero, so each chain must
    hold exactly the announced taps.
    """
    announced = trace["cir_reads"].get(label)
    chains = [c for c in range(2) if trace["cir"].get((label, c))]
    if announced is None:
        return f"chains {chains} without a read-back header" if chains else "no read-back"
    first, count = announced
    wanted = set(range(first, first + count))
    for chain in range(2):
        rows = trace["cir"].get((label, chain), [])
        taps = [row[0] for row in rows]
        if not rows:
            return f"chain {chain} not read"
        if len(taps) != len(wanted) or set(taps) != wanted:
            return f"chain {chain} holds {len(set(taps) & wanted)} of taps {first} to {first + count - 1}"
    return None


def model_first_path(trace, record, symbol):
    """Bit-exact first path of a frame from both chains' CIRs and its traced fp_done.

    Both chains must be read back, so the caller checks missing_taps first.
    The span and the carrier setting come from the frame's SF line. Returns
    (result, span, scale, cirs), or None when fp_done was not traced.
    """
    label = record["label"]
    traced = record.get("fp")
    if traced is None:
        return None
    chain = int(trace["config"]["chain"])
    cirs = [cir_taps(trace, label, c, symbol) for c in range(2)]
    if any(c is None for c in cirs):
        raise ValueError(f"{label}: CIR of a chain missing for the first-path model")
    fp_noise = int(trace["config"].get("fp_noise", FP_NOISE))
    fp_peak = int(trace["config"].get("fp_peak", FP_PEAK))
    result = fp.first_path(cirs, chain, int(record["peak_tap"]), fp_noise, fp_peak,
                           traced["span"], traced["scale"])
    return result, traced["span"], traced["scale"], cirs


def check_cir(trace, record, report, symbol, code_len):
    """Bit-exact first path of a frame whose CIRs were read back; True when the model ran."""
    label = record["label"]
    chain = int(trace["config"]["chain"])
    peak_tap = int(record["peak_tap"])
    if label not in trace["cir_reads"] and not any(trace["cir"].get((label, c)) for c in range(2)):
        return False
    missing = missing_taps(trace, label)
    if missing is not None:
        report.expect(f"{label}: read-back of both chains for the two-chain first path",
                      "complete", missing)
        return False
    model = model_first_path(trace, record, symbol)
    if model is None:
        report.expect(f"{label}: fp_done of the frame traced (SF line, +fptrace or +dump)",
                      "traced", "missing")
        return False
    result, span, _, cirs = model
    traced = record["fp"]
    taps_i, taps_q = cirs[chain]

    # bit-exact first path, refinement and PDoA on the published CIRs
    report.expect(f"{label}: fp_index from the published CIR (span {span})",
                  result["fp_index"], traced["fp_index"], traced["cycle"])
    report.expect(f"{label}: FP_INDEX register from the wide index",
                  seq.index_register(traced["fp_index"]), int(record["fp_index"]))
    report.expect(f"{label}: FP_AMP from the published CIR", result["fp_amp"],
                  int(record["fp_amp"]))
    report.expect(f"{label}: PEAK_AMP from the published CIR", result["peak"],
                  int(record["peak_amp"]))
    report.expect(f"{label}: NOISE from the published CIR", result["noise"],
                  int(record["noise"]))
    report.expect(f"{label}: PDOA from both published CIRs", result["pdoa"],
                  int(record["pdoa"]))

    # float shape around the peak against the channel; the common phase of
    # the link drops out of the normalized correlation
    paths = next(iter(trace["paths"].values()), [])
    if not paths:
        report.expect(f"{label}: channel paths in the trace", "present", "missing")
        return True
    relative = [(delay - paths[0][0], gain) for delay, gain in paths]
    first = float(record["first"])
    offset = peak_tap + (ranging.signed_difference(int(first), int(record["rmarker"]))
                         + first - int(first)) / ranging.UNITS_PER_SAMPLE
    # The CIR sits at the mean drift residual, which is not readable, and is
    # smeared over the residual span, so the best of a range of shifts counts.
    drift = min(abs(float(record.get("ppm", 0.0))) * 1e-6 * int(record["acc"]) * symbol, 1.0)
    low = max(peak_tap - ranging.WINDOW_PRE, 0)
    high = min(peak_tap + 8, symbol)
    measured = [complex(i, q) for i, q in zip(taps_i[low:high], taps_q[low:high])]
    best_match, best_shift = -1.0, 0.0
    for shift in [k / 16 for k in range(-24, 25)]:
        model = sum(ranging.cir_float(relative, offset + shift + drift * (k / 7 - 0.5), symbol,
                                      code_len) for k in range(8)) / 8
        match = ranging.shape_match(measured, model[low:high])
        if match > best_match:
            best_match, best_shift = match, shift
    report.checks += 1
    if best_match < SHAPE_MIN:
        report.errors.append(f"TEST FAILED: {report.prefix}, {label}: CIR shape against the "
                             f"channel: expected correlation >= {SHAPE_MIN}, seen {best_match:.3f}")
    report.within(f"{label}: refined first path against the channel's first path in the CIR",
                  offset + best_shift, int(record["fp_index"]) / 128, 1)
    return True


def check_adc(trace, record, report, symbol, spread, length, combine):
    device = int(record["device"])
    rows = trace["adc"].get(device)
    if not rows or not any(row[1] for row in rows):
        return
    chain = int(trace["config"]["chain"])
    code = rx.code_elements(trace["code"], length)
    cfar = int(trace["config"].get("acq_cfar", ACQ_CFAR))
    peak_time, detection = ranging.acquisition_peak(rows, chain, code, spread, combine, cfar,
                                                    nco_word=nco_init(trace),
                                                    loads=nco_loads(trace, device))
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

    # Every slip up to the RMARKER moves it by one sample. Slip times are not
    # readable, and at offsets within 40 ppm slips are over 3,000 cycles apart,
    # so only the last slip of the frame can fall after the RMARKER.
    slips = int(record.get("slips", 0))
    before = sorted({slips, slips - (slips > 0) + (slips < 0)})
    allowed = [ranging.rmarker_from_peak(ranging.wrap(peak_time + ranging.UNITS_PER_SAMPLE * count),
                                         float(record["strongest"]), symbol, spread)
               for count in before]
    seen = int(record["rmarker"])
    report.checks += 1
    if seen not in allowed:
        report.errors.append(f"TEST FAILED: {report.prefix}, {record['label']}: RMARKER from the "
                             f"bit-exact coarse peak and {slips} slips: expected one of {allowed}, "
                             f"seen {seen}")


# ----------------------------------------------------------------------------
# Coarse offset word
# ----------------------------------------------------------------------------

COARSE_LOAD_CYCLES = 22
PHASE_HUNT = 7


def check_coarse(trace, report, symbol, psr):
    """Coarse word of every detection against the rule of the offset tracker.

    The first K DIFF projections after a detection in RX_HUNT (K by symbol
    length) are added into D, and the word loaded 22 cycles after the K-th is
    the model's coarse word from W and D, which keeps W below the magnitude
    floor. W is the last word loaded before the detection. Returns the frames
    checked and how many of them kept W.
    """
    count = cfo.coarse_symbols(symbol, psr)
    checked = kept = 0
    for device, verdicts in trace["verdicts"].items():
        projections = trace["projections"].get(device, [])
        loads = [(row[0], row[2]) for row in trace["commands"].get(device, []) if row[1]]
        for cycle, phase, detect, *_ in verdicts:
            if not detect or phase != PHASE_HUNT:
                continue
            diffs = [row for row in projections if row[0] > cycle and not row[1]][:count]
            before = [word for at, word in loads if at <= cycle]
            if len(diffs) < count or not before:
                continue
            total_i = sum(row[2] for row in diffs)
            total_q = sum(row[3] for row in diffs)
            _, magnitude = cfo.cordic(total_i + count // 2, total_q + count // 2)
            below = magnitude < cfo.COARSE_MIN * count
            word = before[-1] % cfo.NCO_MOD
            expected = cfo.coarse_word(word, total_i, total_q, symbol, psr)
            load_cycle = diffs[-1][0] + COARSE_LOAD_CYCLES
            seen = [w % cfo.NCO_MOD for at, w in loads if at == load_cycle]
            report.expect(f"coarse word after the detection in cycle {cycle} ({count} DIFF "
                          f"projections, D = {total_i} {total_q}, CORDIC magnitude {magnitude}, "
                          f"floor {cfo.COARSE_MIN * count})", expected,
                          seen[0] if seen else "no load", load_cycle)
            print(f"coarse: detection {cycle}, D {total_i} {total_q} over {count} projections, "
                  f"magnitude {magnitude}{' below the floor' if below else ''}, "
                  f"word {cfo.signed(expected, 24)}")
            checked += 1
            kept += below
    return checked, kept


def nco_init(trace):
    """NCO_INIT of the receiver; zero in the frames that do not record it."""
    return int(trace["rxcfg"]["nco"]) if trace["rxcfg"] else 0


def nco_loads(trace, device):
    """Cycle to word of every traced NCO load of a device, or None untraced."""
    commands = trace["commands"].get(device)
    if not commands:
        return None
    return {cycle: word % (1 << 24) for cycle, load, word, _, _, _ in commands if load}


def traced_slips(trace, device, first_cycle):
    """Traced slips as (stream index, direction) of the derotated stream."""
    return [(8 * (cycle - rx.RFE_LAT - first_cycle) + lane, direction)
            for cycle, _, _, slip, direction, lane in trace["commands"].get(device, []) if slip]


def traced_accumulation(trace, device, stream, first_cycle, prf, code_len):
    """The frame's accumulation fed with the commands that nvu_cir received.

    Commands carry the cycle tag of the delayed samples they are aligned
    with, so the model takes them with the samples of that tag. Returns the
    Accumulation, or None without a traced start.
    """
    commands = {}
    for tag, valid, start, time, freeze, resume, confirm, cancel, slip, direction, lane in \
            trace["cir_commands"].get(device, ()):
        commands[tag] = (valid, start, time, freeze, resume, confirm, cancel, slip, direction, lane)
    starts = sorted(tag for tag, command in commands.items() if command[1])
    if not starts:
        return None
    start_tag = starts[-1]
    acc = cir.Accumulation(prf, code_len, commands[start_tag][2], start_tag)
    samples_i, samples_q = stream
    for tag in range(start_tag, first_cycle + len(samples_i) // 8):
        command = commands.get(tag, (1, 0, 0, 0, 0, 0, 0, 0, 0, 0))
        if tag < first_cycle or not command[0]:
            continue
        if command[6]:
            return None
        lanes = slice(8 * (tag - first_cycle), 8 * (tag - first_cycle) + 8)
        slip = (command[9], command[8]) if command[7] else None
        acc.feed(tag, tag, samples_i[lanes], samples_q[lanes], slip, command[3], command[4],
                 command[5])
        if acc.stopped:
            break
    return acc


def sfd_elements(table, count):
    """SFD_TABLE word to ternary elements; 2'b10 acts as 0."""
    values = {0: 0, 1: 1, 2: 0, 3: -1}
    return [values[(table >> (2 * j)) & 3] for j in range(count)]


def held_slips(word, detect, capture, end, accumulated=None):
    """Slips of the undelayed stream while CFO_CFG.HOLD keeps W on NCO_INIT.

    R runs from zero in the cycle after the detection at the rate that W
    gives. The capture cycle carries the first CIR sample in the delayed
    stream, and from two cycles later slips keep R within half a sample of
    the middle of the delayed residuals of the cycles that the first
    accumulated symbols of the template cover (all cycles up to end when
    accumulated is None). Returns (cycle, direction)
    with +1 for REPEAT, for slips issued before end.
    """
    rate = cfo.drift_rate(cfo.ppm_fixed(word))
    if rate == 0:
        return []
    origin = detect + 1
    last = end if accumulated is None else capture + accumulated
    drift = cfo.Drift()
    low = high = None
    slips = []
    for cycle in range(origin, end):
        # the value of delayed cycle cycle-2 reaches the range in this cycle
        taken = cycle - 2
        if capture <= taken < last:
            value = drift.delayed(taken - origin, rx.RFE_DLY_CYC)
            low = value if low is None else min(low, value)
            high = value if high is None else max(high, value)
            drift.reference(low, high)
        if cycle == capture + 1:
            drift.rearm()
        slip = drift.step(rate, enabled=cycle >= capture + 2)
        if slip and cycle + 1 < end:
            slips.append((cycle + 1, slip))
    return slips


def window_cir(samples, start, count, slips, symbol, period, code, spread, shift):
    """Despread CIR of one part (I or Q) over a window with slips, as numpy."""
    values = np.asarray(samples[start:], dtype=np.int64)
    steps = np.zeros(len(values), dtype=np.int64)
    for index, direction in slips:
        if index > start:
            steps[index - start] += -1 if direction == cir.REPEAT else 1
    positions = np.arange(len(values)) + np.cumsum(steps)
    inside = positions < count * symbol
    entries = np.bincount(positions[inside] % period, weights=values[inside],
                          minlength=period).astype(np.int64)
    folded = entries.reshape(period // symbol, symbol).sum(axis=0)
    h = np.zeros(symbol, dtype=np.int64)
    for i, c in enumerate(code):
        if c:
            h += c * np.roll(folded, -i * spread)
    if shift:
        h = (h + (1 << (shift - 1))) >> shift
    return [int(v) for v in np.clip(h, cir.CIR_MIN, cir.CIR_MAX)]


def check_cir_exact(trace, record, report, symbol, spread, length, held):
    """Published CIRs of both chains against the model on the dumped ADC samples.

    The window ends with the preamble-end symbol, SFD symbol j0, whose coarse
    peak position lies S - j0 symbols before the RMARKER on the CIR tap grid.
    Its first symbol is searched, and ACC_COUNT must then give the length as
    the coherent count, in which the preamble-end symbol counts with its SFD
    element. With the loop held, slips follow from NCO_INIT, which
    CFO_CFG.HOLD keeps all frame, and the traced slips must agree. With the
    loop closed, the traced NCO loads and slips drive the model.
    """
    label = record["label"]
    device = int(record["device"])
    rows = trace["adc"].get(device)
    cirs = [cir_taps(trace, label, c, symbol) for c in range(2)]
    setup = trace["rxcfg"]
    if not rows or any(c is None for c in cirs) or setup is None:
        report.expect(f"{label}: ADC samples, both CIRs and the receiver set-up in the trace",
                      "present", "missing")
        return
    config = trace["config"]

    sfd_count = 16 if int(trace["head"].get("sfd16", 0)) else 8
    elements = sfd_elements(int(setup["sfd"], 16), sfd_count)
    first_end = next((j for j, e in enumerate(elements[:-1]) if e != 1), None)
    if first_end is None:
        report.expect(f"{label}: SFD table with an element other than +1", "one", "none")
        return

    errors = len(report.errors)
    skipped = int(setup["skip"])
    traced = bool(trace["cir_commands"].get(device)) and not held
    if not traced:
        # The frozen symbols are the SFD symbols after the preamble end that
        # start before the confirmation, and an exact contiguous window shows
        # that none lies inside it.
        report.checks += 1
        if not 0 <= skipped <= sfd_count - 1 - first_end:
            report.errors.append(f"TEST FAILED: {report.prefix}, {label}: skipped symbols in "
                                 f"ACC_COUNT: expected 0 to {sfd_count - 1 - first_end}, "
                                 f"seen {skipped}")
    if held:
        report.expect(f"{label}: CFO_NCO under CFO_CFG.HOLD", int(setup["nco"]) % (1 << 24),
                      int(record["cfo_nco"]) % (1 << 24))
    loads = nco_loads(trace, device)
    if not held and loads is None:
        report.expect(f"{label}: NCO loads and slips of the closed loop in the trace", "present",
                      "missing")
    if len(report.errors) > errors:
        return

    # model front end and detection cycle
    code = rx.code_elements(trace["code"], length)
    word = nco_init(trace)
    streams = [ranging.front_end_samples(rows, c, nco_word=word, loads=loads) for c in range(2)]
    _, detection = ranging.acquisition_peak(rows, int(config["chain"]), code, spread,
                                            int(config["acq_m"]),
                                            int(config.get("acq_cfar", ACQ_CFAR)), nco_word=word,
                                            loads=loads)
    if any(s is None for s in streams) or detection is None:
        report.expect(f"{label}: model front end and detection on the ADC samples", "detection",
                      "none")
        return
    first_cycle = streams[0][0]
    prf = int(trace["head"]["prf"])
    code_len = int(trace["head"]["code"])
    shift = int(config["cir_shift"])

    # closed loop: the commands that nvu_cir received drive the model
    if traced:
        exact = True
        for chain in range(2):
            acc = traced_accumulation(trace, device, streams[chain][1:], first_cycle, prf,
                                      code_len)
            if acc is None or not acc.stopped:
                report.expect(f"{label}: chain {chain} traced accumulation confirmed", "stopped",
                              "none" if acc is None else "running")
                return
            taps, _ = cir.despread(acc.result(), code, spread, symbol, shift)
            differences = sum(tuple(model) != (cirs[chain][0][k], cirs[chain][1][k])
                              for k, model in enumerate(taps))
            report.expect(f"{label}: chain {chain} CIR against the model with the traced "
                          f"commands (taps differing)", 0, differences)
            exact = exact and differences == 0
        report.expect(f"{label}: skipped symbols in ACC_COUNT", acc.skipped, skipped)
        coherent = min(max(acc.accumulated + elements[first_end] - 1, 0), cir.COUNT_MAX)
        report.expect(f"{label}: ACC_COUNT of {acc.accumulated} symbols ending with SFD element "
                      f"{elements[first_end]}", coherent, int(record["acc"]))
        if exact:
            print(f"{label}: CIR of both chains bit-exact with the traced commands, "
                  f"{acc.accumulated} symbols accumulated, {acc.skipped} skipped, "
                  f"{len(acc.applied_slips)} slips")
        return

    detect = first_cycle + detection["last_cycle"] + rx.RFE_LAT + rx.ACQ_DET_LAT
    peak_tap = int(record["peak_tap"])
    _, _, _, period = cir.dimensions(int(trace["head"]["prf"]), int(trace["head"]["code"]))
    rmarker = ranging.signed_difference(int(record["rmarker"]) - int(record.get("rx_shift", 0)),
                                        ranging.UNITS_PER_CYCLE * first_cycle)
    marker = rmarker // ranging.UNITS_PER_SAMPLE
    end_cycle = first_cycle + marker // 8 + rx.RFE_LAT + 1

    traced = traced_slips(trace, device, first_cycle)
    held_memo = {}

    def capture_of(start):
        return first_cycle + start // 8 + rx.RFE_LAT + rx.RFE_DLY_CYC

    def rule_slips(start, accumulated=None):
        """Slips of the held-loop rule as (index, direction) of the derotated stream."""
        key = (capture_of(start), accumulated)
        if key not in held_memo:
            held_memo[key] = [(8 * (cycle - rx.RFE_LAT - first_cycle),
                               cir.REPEAT if sign > 0 else cir.SKIP)
                              for cycle, sign in held_slips(word, detect, key[0], end_cycle,
                                                            accumulated=accumulated)]
        return held_memo[key]

    def count_of(start, slips):
        position = marker - start + sum(-1 if direction == cir.REPEAT else 1
                                        for index, direction in slips
                                        if start < index <= marker)
        if (position - peak_tap) % symbol:
            return 0
        return (position - peak_tap) // symbol - (sfd_count - first_end) + 1

    def window_end(start, count, slips):
        """First stream index past the window of count symbols."""
        index = start + count * symbol
        while True:
            moved = sum(-1 if direction == cir.REPEAT else 1
                        for slip_index, direction in slips if start < slip_index <= index)
            if index - start + moved >= count * symbol:
                return index
            index += 1

    # First symbol by search, latest first. With the loop held, the traced
    # slips guide the search and the held-loop rule must then give the same
    # slips and the same window.
    guide = traced if (traced or not held) else None
    found = None
    best = None
    for start in range(marker - peak_tap, -1, -1):
        slips = guide if guide is not None else rule_slips(start)
        count = count_of(start, slips)
        if count < 1:
            continue
        model = (window_cir(streams[0][1], start, count, slips, symbol, period, code, spread,
                            shift) +
                 window_cir(streams[0][2], start, count, slips, symbol, period, code, spread,
                            shift))
        differences = sum(a != b for a, b in zip(model, cirs[0][0] + cirs[0][1]))
        if best is None or differences < best[0]:
            best = (differences, start, count)
        if differences == 0:
            found = (start, count, slips)
            break
    if found is not None and held:
        start, count, slips = found
        # the slip reference covers the symbols that the SFD template holds
        template = min(count, cfo.TEMPLATE_SYMBOLS)
        accumulated = window_end(start, template, slips) // 8 - start // 8
        rule = rule_slips(start, accumulated)
        if count_of(start, rule) != count:
            found = None
            best = (best[0], start, count)
        else:
            found = (start, count, rule)
    report.checks += 1
    if found is None:
        where = f"{best[0] if best else 'no'} taps differing at best"
        report.errors.append(
            f"TEST FAILED: {report.prefix}, {label}: chain 0 CIR against the model accumulation "
            f"ending with SFD symbol {first_end}, NCO word {word}: expected an equal window with "
            f"the slips of the {'held' if held else 'traced'} loop, seen {where}")
        return
    start, count, slips = found

    # traced slips against the held-loop rule
    if held and trace["commands"].get(device):
        report.expect(f"{label}: traced slips up to the RMARKER against the held-loop rule",
                      [slip for slip in slips if slip[0] <= marker],
                      [slip for slip in traced if slip[0] <= marker])

    # both chains through the superperiod accumulator and despreader
    exact = True
    for chain in range(2):
        acc = cir.accumulate_stream(streams[chain][1], streams[chain][2], first_cycle, start,
                                    count, prf, code_len, slips)
        report.expect(f"{label}: chain {chain} model accumulation stopped after the window",
                      (True, count), (acc.stopped, acc.accumulated))
        taps, _ = cir.despread(acc.result(), code, spread, symbol, shift)
        differences = sum(tuple(model) != (cirs[chain][0][k], cirs[chain][1][k])
                          for k, model in enumerate(taps))
        report.expect(f"{label}: chain {chain} CIR against the model on the window (taps "
                      f"differing)", 0, differences)
        exact = exact and differences == 0
    if exact:
        applied = sum(1 for index, _ in slips if start < index)
        print(f"{label}: CIR of both chains bit-exact, {count} symbols from sample {start} of the "
              f"received stream, NCO word {word}, {applied} slips")

    coherent = min(max(count + elements[first_end] - 1, 0), cir.COUNT_MAX)
    report.expect(f"{label}: ACC_COUNT of {count} symbols ending with SFD element "
                  f"{elements[first_end]}", coherent, int(record["acc"]))


# ----------------------------------------------------------------------------
# Loop word at the SFD and attack flags of genuine frames
# ----------------------------------------------------------------------------

LOAD_CYCLES = 22
ANGLE_CYCLES = 19
SETTLE_CYCLES = 80
RESULT_CYCLES = 35
FINISH_CYCLES = 56
WORD_BOUND_PPM = 1.0
DATA_LOAD_CYCLES = 4
EVENT_ATTACK = 11


def traced_frames(folder, device=TAG):
    """Per frame label, in order, the truth and the traced ports of one device.

    A frame runs from its channel record to the next one, because the receiver
    is started after the channel is set up.
    """
    frames = []
    current = None
    with open(os.path.join(folder, "e2e_trace.txt")) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "#channel" and int(words[2]) == 1 - device:
                fields = parse_fields(" ".join(words[3:]))
                current = {"label": words[1], "ppm": float(fields["ppm"]), "loads": [],
                           "verdicts": [], "projections": [], "phases": [], "events": None,
                           "class": None, "end_word": None,
                           "gains": (cfo.KP_DEFAULT, cfo.KI_DEFAULT)}
                frames.append(current)
            elif current is None:
                continue
            elif words[0] == "F" and int(words[1]) == device and int(words[3]):
                current["loads"].append((int(words[2]), int(words[4]) % cfo.NCO_MOD))
            elif words[0] == "S" and int(words[1]) == device:
                current["verdicts"].append(tuple(int(v) for v in words[2:11]))
            elif words[0] == "Q" and int(words[1]) == device:
                current["projections"].append(tuple(int(v) for v in words[2:6]))
            elif words[0] == "FD" and int(words[1]) == device:
                current["phases"].append((int(words[2]), int(words[3])))
            elif words[0] == "#target_rx":
                current["events"] = int(parse_fields(" ".join(words[2:]))["events"])
            elif words[0] == "#rx" and words[1] == current["label"] and "cfo_nco" in words:
                current["end_word"] = int(words[words.index("cfo_nco") + 1])
            elif words[0] == "#class" and words[1] == current["label"]:
                current["class"] = " ".join(words[2:])
            elif words[0] == "#gains" and words[1] == current["label"]:
                fields = parse_fields(" ".join(words[2:]))
                current["gains"] = (int(fields["kp"]), int(fields["ki"]))
    return frames


def block_sum(values):
    """Sum of a projection block with the polarity of each projection removed."""
    total_i = total_q = 0
    for value_i, value_q in values:
        if value_i < 0:
            value_i, value_q = -value_i, -value_q
        total_i += value_i
        total_q += value_q
    return total_i, total_q


def loop_at_sfd(frame, symbol, psr):
    """Loop and fit of the offset tracker run on the traced projections of one frame.

    The loop starts from the traced coarse load, 22 cycles after the K-th DIFF
    projection that follows the last detection in RX_HUNT, because --coarse
    checks that word against its rule. Template projections from
    cfo_coarse_done on form blocks of B, each of which updates the loop,
    unless its load would come after the frame end. They include the one
    projection that can follow sfd_confirm (NVU-1 SFD Unit Specification,
    section 5.2). Every accepted block enters the fit in the cycle its angle
    leaves the CORDIC, with the NCO phase of the traced loads. The preamble
    finish then gives the fit word. Returns a dict with the loop, the loop
    before the fit load with the reference word and quotient of the finish,
    the block loads it expects by cycle, the fit word or None, and the
    detection, coarse load, confirm and frame end cycles, or None without a
    detection.
    """
    detections = [row[0] for row in frame["verdicts"] if row[2] and row[1] == PHASE_HUNT]
    confirms = [row[0] for row in frame["verdicts"] if row[4]]
    confirm = confirms[-1] if confirms else None
    detections = [cycle for cycle in detections if confirm is None or cycle < confirm]
    if not detections:
        return None
    detect = detections[-1]
    ends = [row[0] for row in frame["verdicts"] if row[7] and row[0] > detect]
    end = ends[0] if ends else None
    later = [row for row in frame["projections"] if row[0] > detect]
    count = cfo.coarse_symbols(symbol, psr)
    diffs = [row for row in later if not row[1]][:count]
    if len(diffs) < count:
        return None
    coarse_at = diffs[-1][0] + LOAD_CYCLES
    coarse = [word for cycle, word in frame["loads"] if cycle == coarse_at]
    if not coarse:
        return None

    # lagged words from the traced loads
    before = [word for cycle, word in frame["loads"] if cycle <= detect]
    words = cfo.Words(detect, before[-1] if before else 0)
    for cycle, word in frame["loads"]:
        if cycle > detect:
            words.load(cycle, word)

    # blocks, loop and fit
    loop = cfo.Loop(coarse[0], *frame["gains"], wide=cfo.MODES[symbol][4])
    fit = cfo.Fit()
    expected = {}
    size = cfo.MODES[symbol][2]
    block = []
    projections = 0
    for cycle, template, value_i, value_q in later:
        if not template or cycle < coarse_at + SETTLE_CYCLES:
            continue
        # an update that would land after the frame end is never loaded
        if end is not None and cycle + LOAD_CYCLES > end:
            break
        block.append((value_i, value_q))
        projections += 1
        if len(block) < size:
            continue
        updates = loop.updates
        word = loop.block(block, symbol)
        if loop.updates != updates:
            expected[cycle + LOAD_CYCLES] = word
            angle = cfo.cordic_angle(*block_sum(block))
            fit.add(cfo.SOURCE_BLOCK, cycle + ANGLE_CYCLES, angle, words,
                    cfo.block_weights(projections - size + 1, size))
        block = []
    loop_word = loop.frequency
    blocks_only = copy.copy(loop)

    # preamble finish and its fit load
    quotient = fit.quotient() if confirm is not None else None
    fit_word = None
    if quotient is not None:
        fit_word = loop.load_fit(fit.reference, quotient)
    return {"loop": loop, "expected": expected, "fit_word": fit_word, "loop_word": loop_word,
            "blocks_only": blocks_only, "fit": (fit.reference, quotient), "detect": detect,
            "coarse_at": coarse_at, "confirm": confirm, "end": end}


def check_block_loads(frame, result, report):
    """Block loads of the model's loop against the traced NCO loads up to the last block."""
    expected = result["expected"]
    last = max(expected, default=result["coarse_at"])
    seen = {cycle: word for cycle, word in frame["loads"] if result["coarse_at"] < cycle <= last}
    for cycle in sorted(set(expected) | set(seen)):
        report.expect(f"{frame['label']}: NCO load of the offset tracker model",
                      expected.get(cycle, "no load"), seen.get(cycle, "no load"), cycle)
    return last


def fit_window(confirm):
    """First and latest cycle of the fit load of the preamble finish in a frame without STS."""
    return confirm + RESULT_CYCLES + 1, confirm + RESULT_CYCLES + FINISH_CYCLES + 1


def check_sfd_word(folder, report, symbol, psr):
    """F of the offset tracker at the SFD of every frame against the true word.

    F is not a port, so it comes from the specified loop and fit run on the
    traced projections. The block loads that the model expects must equal the
    traced NCO loads up to the last block, and the fit load of the preamble
    finish must appear among the loads from cfo_res_valid to the latest ready
    cycle of the fit, which ties the model's F to the design's. F at the SFD is
    the word of that fit load, or the loop's F where the fit gives no slope or
    the frame ends before the result. Returns the frames checked.
    """
    bound = cfo.word_for_ppm(WORD_BOUND_PPM)
    checked = 0
    for frame in traced_frames(folder):
        label = frame["label"]
        result = loop_at_sfd(frame, symbol, psr)
        if result is None:
            report.expect(f"{label}: detection and coarse load traced", "traced", "missing")
            continue
        loop, expected = result["loop"], result["expected"]
        coarse_at, confirm, end = result["coarse_at"], result["confirm"], result["end"]

        check_block_loads(frame, result, report)

        # fit load of the preamble finish
        fit_word = result["fit_word"]
        frequency = loop.frequency
        fit_seen = "-"
        if fit_word is not None:
            first, latest = fit_window(confirm)
            window = [word for cycle, word in frame["loads"] if first <= cycle <= latest]
            fit_seen = " ".join(str(cfo.signed(word, 24)) for word in window) or "none"
            if end is None or end > latest:
                report.expect(f"{label}: fit load of the preamble finish among the NCO loads of "
                              f"cycles {first} to {latest}", cfo.signed(fit_word, 24),
                              cfo.signed(fit_word, 24) if fit_word in window else
                              f"loads {fit_seen}", confirm)
            elif fit_word not in window:
                frequency = result["loop_word"]

        truth = cfo.word_for_ppm(frame["ppm"])
        error = cfo.signed(frequency - truth, 24)
        loop_error = cfo.signed(result["loop_word"] - truth, 24)
        where = f"cycle {confirm}" if confirm is not None else "no sfd_confirm, last block"
        source = "fit load" if frequency == fit_word else "loop"
        report.within(f"{label}: word F at the SFD ({where}, {source}) against the true word "
                      f"{cfo.signed(truth, 24)} (NCO LSB)", 0.0, float(error), bound)
        print(f"{label}: offset {frame['ppm']:+.3f} ppm, detection {result['detect']}, "
              f"{'confirm ' + str(confirm) if confirm is not None else 'no confirm'}, "
              f"{loop.updates} loop updates, loop F {cfo.signed(result['loop_word'], 24)} "
              f"({loop_error / bound * WORD_BOUND_PPM:+.3f} ppm), fit word "
              f"{cfo.signed(fit_word, 24) if fit_word is not None else '-'}, traced loads after "
              f"the confirm {fit_seen}, F at the SFD {cfo.signed(frequency, 24)} against "
              f"{cfo.signed(truth, 24)}, error {error / bound * WORD_BOUND_PPM:+.3f} ppm, "
              f"CFO_NCO at the frame end "
              f"{frame['end_word'] if frame['end_word'] is not None else '-'}")
        checked += 1
    report.expect("frames with a traced loop", True, checked > 0)
    return checked


def check_data_loop(folder, report, symbol, psr):
    """Loads of the offset tracker after the preamble, replayed with the data rule.

    The loop and fit of check_sfd_word give the state before the fit load: the
    block loads must equal the traced loads, and the fit word of the preamble
    finish must be among the traced loads of its window, which places it. From
    there every traced data phase error whose load comes by the frame end
    updates the loop at the data shifts, 4 cycles after its dem_phase_valid,
    and one whose load meets the fit load is dropped. Every traced load after
    the last block up to the frame end must be one that the model expects,
    with its word, and CFO_NCO of a received frame must equal F at the frame
    end. STS partial sums are not traced, so the replay holds for frames
    without STS only. Returns the frames checked, how many of them had data
    updates and how many had data updates at k < 16.
    """
    checked = with_data = early = 0
    for frame in traced_frames(folder):
        label = frame["label"]
        result = loop_at_sfd(frame, symbol, psr)
        if result is None or result["confirm"] is None:
            if frame["phases"]:
                report.expect(f"{label}: detection, coarse load and confirm before the data "
                              "phase errors", "traced", "missing")
            continue
        confirm, end = result["confirm"], result["end"]
        if end is None:
            report.expect(f"{label}: frame end after the confirm", "traced", "missing", confirm)
            continue
        last = check_block_loads(frame, result, report)

        # fit load of the preamble finish, placed by its traced cycle
        fit_word = result["fit_word"]
        fit_at = None
        if fit_word is not None:
            first, latest = fit_window(confirm)
            window = [(cycle, word) for cycle, word in frame["loads"] if first <= cycle <= latest]
            matches = [cycle for cycle, word in window if word == fit_word]
            if matches:
                fit_at = matches[0]
            elif end > latest:
                report.expect(f"{label}: fit load of the preamble finish among the NCO loads of "
                              f"cycles {first} to {latest}", cfo.signed(fit_word, 24),
                              "loads " + (" ".join(str(cfo.signed(word, 24))
                                                   for _, word in window) or "none"), confirm)
                continue

        # data updates from the design's state at the first of them
        loop = result["blocks_only"]
        updates = sorted((cycle + DATA_LOAD_CYCLES, cycle, error)
                         for cycle, error in frame["phases"] if cycle > confirm)
        expected = {}
        if fit_at is not None and fit_at <= end:
            expected[fit_at] = (fit_word, "fit load")
        fitted = False
        counts = []
        for load_at, cycle, error in updates:
            if load_at > end:
                break
            if fit_at is not None and not fitted and fit_at <= load_at:
                loop.load_fit(*result["fit"])
                fitted = True
            if load_at == fit_at:
                continue
            counts.append(loop.updates)
            word = loop.data(error)
            expected[load_at] = (word, f"data update k = {counts[-1]}, phase error {error} at "
                                       f"cycle {cycle}")
        if fit_at is not None and not fitted and fit_at <= end:
            loop.load_fit(*result["fit"])

        seen = {cycle: word for cycle, word in frame["loads"] if last < cycle <= end}
        for cycle in sorted(set(expected) | set(seen)):
            word, source = expected.get(cycle, ("no load", "no update"))
            report.expect(f"{label}: NCO load after the preamble ({source})",
                          cfo.signed(word, 24) if word != "no load" else word,
                          cfo.signed(seen[cycle], 24) if cycle in seen else "no load", cycle)
        if frame["end_word"] is not None:
            report.expect(f"{label}: CFO_NCO against F of the model at the frame end",
                          cfo.signed(loop.frequency, 24), frame["end_word"], end)
        low = sum(1 for k in counts if k < 16)
        print(f"{label}: {len(counts)} data updates from k = {counts[0] if counts else '-'}, "
              f"{low} at k < 16, fit load {'at cycle ' + str(fit_at) if fit_at else 'none'}, "
              f"{len(seen)} traced loads from cycle {last + 1} to the frame end {end}, F at the "
              f"frame end {cfo.signed(loop.frequency, 24)}, CFO_NCO "
              f"{frame['end_word'] if frame['end_word'] is not None else '-'}")
        checked += 1
        with_data += bool(counts)
        early += low > 0
    report.expect("frames with replayed data updates", True, with_data > 0)
    return checked, with_data, early


def check_attack(folder, report):
    """No frame of a genuine STS raises ATTACK or leaves STS_VALID clear."""
    frames = traced_frames(folder)
    for frame in frames:
        label = frame["label"]
        if frame["events"] is not None:
            report.expect(f"{label}: no ATTACK event on a genuine STS", 0,
                          (frame["events"] >> EVENT_ATTACK) & 1)
        if frame["class"] is not None:
            flagged = "ATTACK" in frame["class"] or "STS_VALID clear" in frame["class"]
            report.expect(f"{label}: STS trusted ({frame['class']})", False, flagged)
    report.expect("frames with recorded events", True,
                  any(frame["events"] is not None for frame in frames))
    return len(frames)


# ----------------------------------------------------------------------------
# Slip pairs over a long preamble
# ----------------------------------------------------------------------------

SLIP_MIN_CYC = 256


def pairs_window(folder):
    """First and last tag cycle of the slip-pair frame, its offset and outcome."""
    window = {}
    with open(os.path.join(folder, "e2e_trace.txt")) as handle:
        for line in handle:
            if line.startswith("#pairs "):
                window.update(parse_fields(line[7:]))
    return window


def check_slip_pairs(trace, folder, report):
    """Slips of the offset tracker as traced: spacing, no slip pair, count."""
    window = pairs_window(folder)
    if "first_cycle" not in window or "last_cycle" not in window:
        report.expect("slip-pair frame records", "present", "missing")
        return
    first, last = int(window["first_cycle"]), int(window["last_cycle"])
    ppm = float(window["ppm"])
    slips = sorted((row[0], row[4]) for row in trace["commands"].get(TAG, [])
                   if row[3] and first <= row[0] <= last)
    print(f"slip pairs: {len(slips)} slips at {ppm:+.3f} ppm over cycles {first} to {last}: "
          + " ".join(f"{cycle}{'S' if skip else 'R'}" for cycle, skip in slips[:40]))

    # opposite slips closer than one sample of true drift form a pair
    drift_per_cycle = abs(ppm) * 1e-6 * 8
    pair_cycles = 1.0 / drift_per_cycle if drift_per_cycle > 0 else math.inf
    for (cycle_a, skip_a), (cycle_b, skip_b) in zip(slips, slips[1:]):
        spacing = cycle_b - cycle_a
        report.expect("slip spacing", f"at least {SLIP_MIN_CYC} cycles",
                      f"at least {SLIP_MIN_CYC} cycles" if spacing >= SLIP_MIN_CYC
                      else f"{spacing} cycles", cycle_b)
        if skip_a != skip_b:
            report.expect(f"no slip pair within one sample of true drift "
                          f"({pair_cycles:.0f} cycles)", "no pair",
                          f"{'SKIP' if skip_a else 'REPEAT'} at {cycle_a}, "
                          f"{'SKIP' if skip_b else 'REPEAT'} at {cycle_b}", cycle_b)

    # no more slips than the true drift over the frame allows
    allowed = math.floor(drift_per_cycle * (last - first)) + 1
    report.expect("slips against the true drift over the frame", f"at most {allowed}",
                  f"at most {allowed}" if len(slips) <= allowed else f"{len(slips)}")
    if ppm > 0:
        report.expect("slip direction of a fast sender", "SKIP only",
                      "SKIP only" if all(skip for _, skip in slips) else "REPEAT seen")
    elif ppm < 0:
        report.expect("slip direction of a slow sender", "REPEAT only",
                      "REPEAT only" if not any(skip for _, skip in slips) else "SKIP seen")


def main(folder, exact=False, pairs=False, coarse=False, sfd_word=False, attack=False,
         allow_fail=False, data_loop=False, data_loop_early=False, any_path=False):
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
    spread, length, symbol, psr = frame_mode(head)
    if trace["config"] is None:
        print(f"TEST FAILED: {report.prefix}, no configuration record")
        return 1
    combine = int(trace["config"]["acq_m"])

    exact_frames = 0
    drift_checked = {"fitted": 0, "fallback": 0}
    for record in trace["rx"]:
        link = check_rx_record(trace, record, report, allow_fail, any_path)
        if link is not None:
            if check_cir(trace, record, report, symbol, length):
                exact_frames += 1
            kind = check_drift_term(trace, record, report, symbol)
            if kind is not None:
                drift_checked[kind] += 1
    received = {record["label"] for record in trace["rx"] if record.get("done") == "1"}
    for label in sorted(set(trace["cir_reads"]) - received):
        report.expect(f"{label}: CIR read-back of a frame without a received record", "record",
                      "none")
    if exact_frames:
        print(f"first path of {exact_frames} frames against the bit-exact model on both chains")
    if trace["frames"] or any(drift_checked.values()):
        print(f"drift term checked in {sum(drift_checked.values())} of {len(trace['rx'])} frames, "
              f"{drift_checked['fallback']} of them without a fit slope")
    sts_checked = check_sts_first_path(trace, report)
    if sts_checked:
        print(f"STS first path and trust of {sts_checked} frames against the bit-exact model")
    # the ADC samples belong to the first frame unless the trace names another
    sampled = next((record for record in trace["rx"]
                    if record["label"] == trace.get("adc_label")), trace["rx"][0])
    if trace["adc"] and sampled.get("done") == "1":
        check_adc(trace, sampled, report, symbol, spread, length, combine)
        held = bool(int(trace["config"].get("hold", 0)))
        if held or exact:
            check_cir_exact(trace, sampled, report, symbol, spread, length, held)

    if trace["markers"]:
        kinds = check_markers(trace, report)
        print("slip geometry at the RMARKER: "
              + ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items())))

    if pairs:
        check_slip_pairs(trace, folder, report)

    if coarse:
        checked, kept = check_coarse(trace, report, symbol, psr)
        print(f"coarse word checked after {checked} detections, {kept} below the magnitude floor")
        report.expect("detections with traced DIFF projections", True, checked > 0)

    if sfd_word:
        checked = check_sfd_word(folder, report, symbol, psr)
        print(f"loop word at the SFD checked in {checked} frames")

    if data_loop:
        checked, with_data, early = check_data_loop(folder, report, symbol, psr)
        print(f"data loop replayed in {checked} frames, {with_data} with data updates, {early} "
              f"with data updates at k < 16")
        if data_loop_early:
            report.expect("frames with data updates at k < 16, where the data shifts differ from "
                          "the gears", True, early > 0)

    if attack:
        checked = check_attack(folder, report)
        print(f"attack flags checked in {checked} frames")

    if trace["twr"]:
        twr = {k: int(v) if re.fullmatch(r"-?\d+", v) else float(v) for k, v in trace["twr"].items()}
        report.expect("round trip from the four timestamps",
                      ranging.round_trip(twr["t1"], twr["t2"], twr["t3"], twr["t4"]), twr["round"])
        report.within("round trip against twice the true delay", twr["expected"], twr["round"],
                      2 * ranging.TAP_TOLERANCE)
        report.within("round trip against twice the time of flight", 2 * twr["flight"],
                      twr["round"], 2 * ranging.TAP_TOLERANCE)

    for line in report.errors[:20]:
        print(line)
    print(f"{head.get('test', '?')}: {len(trace['rx'])} frames, {report.checks} checks")
    if report.errors or report.checks == 0:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    arguments = [a for a in sys.argv[1:] if not a.startswith("--")]
    sys.exit(main(arguments[0] if arguments else os.environ.get("OUT", "."),
                  "--cir-exact" in sys.argv[1:], "--slip-pairs" in sys.argv[1:],
                  "--coarse" in sys.argv[1:], "--sfd-word" in sys.argv[1:],
                  "--no-attack" in sys.argv[1:], "--allow-fail" in sys.argv[1:],
                  "--data-loop" in sys.argv[1:] or "--data-loop-early" in sys.argv[1:],
                  "--data-loop-early" in sys.argv[1:], "--any-path" in sys.argv[1:]))
