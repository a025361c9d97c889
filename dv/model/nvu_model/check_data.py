# ============================================================================
# check_data.py : STS and data-path end-to-end trace against the model
# ============================================================================

import bisect
import math
import os
import sys

import numpy as np

from . import air, coding, data, pulse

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


# ----------------------------------------------------------------------------
# Data receiver stages against the model
# ----------------------------------------------------------------------------

FINGERS = 4
TEMPLATE_TAPS = 32
TEMPLATE_CENTRE = 16
STS_SEGMENT = 33280
STS_GAP = 512
SOFT_MAX = 7
VIT_START_OFFSET = 128
VIT_WINDOW = 120
VIT_COMMIT = 64


def read_stage_trace(path):
    """Records of the data receiver of the tag, one per commit, with the label
    of the frame sent before it."""
    frames = []
    sent = {}
    label = None
    current = None
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        kind = fields[0]
        if kind == "#send":
            label = fields[1]
        elif kind == "#data" and len(fields) > 2 and fields[1] == "tx":
            sent[fields[2]] = record(fields)
        elif kind == "#channel" and len(fields) > 3 and fields[2] == "0":
            values = dict(zip(fields[3::2], fields[4::2]))
            sent.setdefault("_sigma", {})[fields[1]] = float(values["sigma"])
        elif kind == "#path" and len(fields) > 4 and fields[2] == "0":
            sent.setdefault("_amplitude", {})[fields[1]] = float(fields[4])
        elif kind == "#stages":
            values = dict(zip(fields[2::2], fields[3::2]))
            sent.setdefault("_rs_corr", {})[fields[1]] = int(values["rs_corr"])
        elif kind == "#class":
            sent.setdefault("_class", {})[fields[1]] = " ".join(fields[2:])
        elif kind.startswith("D") and len(kind) == 2 and fields[1] == "1":
            values = [int(v, 16) if kind == "DB" and n == 4 else int(v)
                      for n, v in enumerate(fields[1:], 1)]
            if kind == "DS" and values[2]:
                current = {"label": label, "start": [], "template": {}, "samples": {},
                           "slips": [], "vit_in": [], "vit_out": [], "rs_in": [],
                           "rs_out": [], "results": [], "buffer": [], "words": [],
                           "means": [], "reads": [], "renewals": [], "sets": []}
                frames.append(current)
            if current is None:
                continue
            if kind == "DS":
                current["start"].append(values[2:])
            elif kind == "DT":
                current["template"][values[2]] = complex(values[3], values[4])
            elif kind == "DX":
                current["samples"][values[1]] = values[2:]
            elif kind == "DL":
                current["slips"].append(values[2:])
            elif kind == "DV":
                current["vit_in"].append(values[2:])
            elif kind == "DW":
                current["vit_out"].append(values[2:])
            elif kind == "DR":
                current["rs_in"].append(values[2:])
            elif kind == "DQ":
                current["rs_out"].append(values[2:])
            elif kind == "DE":
                current["results"].append(values[2:])
            elif kind == "DB":
                current["buffer"].append(values[2:])
            elif kind == "DD":
                current["words"].append(values[1:])
            elif kind == "DM":
                current["means"].append(values[1:])
            elif kind == "DP":
                current["reads"].append(values[1:])
            elif kind == "DK":
                current["renewals"].append(values[1:])
            elif kind == "DN":
                current["sets"].append(values[1:])
    return frames, sent


def rake_fingers(template):
    """Four strongest taps by abs(I) + abs(Q), the lower tap first on a tie,
    and their weights after one common shift."""
    kept, _, weights = data.rake_fingers(template, FINGERS)
    return [t - TEMPLATE_CENTRE for t in kept], weights


class WeightSchedule:
    """Weight renewals of nvu_dem replayed on the traced buffer words, reads and template
    mean (NVU-1 Demodulator Specification, sections 3.2 and 4.2 to 4.3)."""

    def __init__(self, frame):
        self.words = sorted((tag, res, slips) for _, tag, res, slips in frame["words"])
        self.means = sorted((cycle, valid, res) for cycle, valid, res in frame["means"])
        self.reads = sorted(frame["reads"])
        self.renewal = data.WeightRenewal(frame["template"], FINGERS)
        self.forced = []
        if not self.reads or not self.words:
            return
        last_tag = max(frame["samples"]) if frame["samples"] else self.reads[-1][1]
        first = self.reads[0][0]
        end = self.reads[-1][0] + max(last_tag - self.reads[-1][1], 0) + 16
        self.tags = {}
        for cycle in range(first, end + 1):
            tag = self.read_tag(cycle)
            self.tags.setdefault(tag, []).append(cycle)
            word = self.word(tag)
            mean = self.mean(cycle)
            before = self.renewal.in_force
            self.renewal.step(cycle, True, word is not None,
                              word[0] if word else 0, word[1] if word else 0,
                              mean[1] if mean else 0, bool(mean and mean[0]))
            if self.renewal.in_force is not before:
                self.forced.append((cycle, self.renewal.in_force))

    def read_tag(self, cycle):
        at = bisect.bisect_right(self.reads, [cycle, float("inf")]) - 1
        if at < 0:
            return None
        start, tag = self.reads[at]
        return tag + cycle - start

    def word(self, tag):
        at = bisect.bisect_right(self.words, (tag, float("inf"), float("inf"))) - 1
        return None if at < 0 or tag is None else self.words[at][1:]

    def mean(self, cycle):
        at = bisect.bisect_right(self.means, (cycle, float("inf"), float("inf"))) - 1
        return None if at < 0 else self.means[at][1:]

    def close_cycle(self, tag, after):
        """First cycle from after on in which the word of the tag is read."""
        cycles = self.tags.get(tag, []) if self.reads else []
        at = bisect.bisect_left(cycles, after)
        return cycles[at] if at < len(cycles) else None

    def compare(self, frame, notes):
        """Renewal starts and the sets they bring against the traced DK and DN lines."""
        if not frame["renewals"] and not frame["sets"]:
            return True
        model = [(cycle, d, count) for cycle, d, count in self.renewal.starts]
        traced = [(cycle, data.displacement(res, tpl) if valid else None, slips)
                  for cycle, _, valid, res, tpl, slips in frame["renewals"]]
        starts_ok = compare_list("weight renewal starts (cycle, D, slip count)", model[:len(traced)],
                                 traced, notes)
        sets_ok = True
        for k, line in enumerate(frame["sets"]):
            if k >= len(model):
                break
            pairs = sorted(zip(line[2::2], line[3::2]))
            sets = data.weight_sets(frame["template"], self.renewal.taps, self.renewal.shift,
                                    model[k][1])
            wanted = sorted(w for j in (-1, 0, 1) for w in sets[j])
            if (line[1], pairs) != (model[k][2], wanted):
                notes.append(f"weight set {k}: model count {model[k][2]} weights {wanted}, "
                             f"design count {line[1]} weights {pairs}")
                sets_ok = False
                break
        return starts_ok and sets_ok

    def weights(self, first_tag, close, scan):
        """Weights of a symbol whose bin-1 burst starts in the word of first_tag and which
        closes in cycle close."""
        if not self.reads or close is None:
            return scan
        in_force = None
        for cycle, sets in self.forced:
            if cycle > close:
                break
            in_force = sets
        if in_force is None:
            return scan
        word = self.word(first_tag)
        sets, count = in_force
        return sets[data.set_choice(word[1] if word else 0, count)]


def stream_sample(samples, n):
    values = samples.get(n >> 3)
    if values is None:
        return None
    lane = n & 7
    return values[2 * lane], values[2 * lane + 1]


def burst_start(nominal, slips):
    """A burst that starts at or after a slip moves by one sample, later
    slips seeing the moved start."""
    start = nominal
    for time, direction in slips:
        if start >= time:
            start += -1 if direction else 1
    return start


def soft_value(metric, level):
    k = max(level.bit_length() - 1 - 2, 0) if level > 0 else 0
    magnitude = min(abs(metric) >> k, SOFT_MAX)
    return magnitude if metric >= 0 else -magnitude


def model_soft_pairs(frame, config, rate, count, first_symbol=0, state=None):
    """Soft (position, polarity) pairs of the bit-exact demodulator of the
    specification, from the traced delayed stream and template."""
    confirms = [s for s in frame["start"] if s[1]] or frame["start"]
    rmarker = confirms[0][3]
    segments = frame["start"][0][7]
    sts = 0 if segments == 0 else (4 if segments == 3 else segments) * STS_SEGMENT + STS_GAP
    phr_start = (rmarker >> 7) + sts
    slips = [(8 * tag + lane, direction) for tag, valid, direction, lane in frame["slips"]
             if 8 * tag + lane > rmarker >> 7]
    offsets, scan = rake_fingers(frame["template"])
    prf = config["prf"]
    z = coding.scrambler(coding.scrambler_seed(config["code"]), 40000)

    if state is None:
        schedule = WeightSchedule(frame)
        state = {"chip": 0, "level": None, "start": phr_start, "schedule": schedule,
                 "read_from": schedule.reads[0][0] if schedule.reads else 0}
    else:
        # the payload is read again after the jump back of the replay
        schedule = state["schedule"]
        state["read_from"] = schedule.reads[-1][0] if schedule.reads else 0
    pairs = []
    missing = 0
    for j in range(count):
        chips = air.BURST_CHIPS[(prf, rate)]
        length = air.SYMBOL_SAMPLES[rate]
        q = state["chip"]
        hop = int(z[q]) if air.HOP_POSITIONS[prf] == 2 else 0
        reference = 1 - 2 * z[q:q + chips].astype(int)
        late = burst_start(state["start"] + length // 2 + hop * chips, slips)
        close = schedule.close_cycle(((late + chips - 1) >> 3) + 5, state["read_from"])
        weights = schedule.weights(late >> 3, close, scan)
        real = []
        for position in (0, 1):
            start = burst_start(state["start"] + position * length // 2 + hop * chips, slips)
            total_i = total_q = 0
            for offset, (weight_i, weight_q) in zip(offsets, weights):
                sum_i = sum_q = 0
                for i in range(chips):
                    sample = stream_sample(frame["samples"], start + i + offset)
                    if sample is None:
                        missing += 1
                        continue
                    sum_i += int(reference[i]) * sample[0]
                    sum_q += int(reference[i]) * sample[1]
                total_i += weight_i * sum_i + weight_q * sum_q
            real.append(total_i)
        select = 1 if abs(real[1]) > abs(real[0]) else 0
        position_metric = abs(real[1]) - abs(real[0])
        polarity_metric = -real[select]
        peak = max(abs(real[0]), abs(real[1]))
        if state["level"] is None:
            state["level"] = peak
        pairs.append((soft_value(position_metric, state["level"]),
                      soft_value(polarity_metric, state["level"]),
                      position_metric, polarity_metric))
        state["level"] += (peak - state["level"]) >> 3
        state["chip"] += chips
        state["start"] += length
    state["missing"] = state.get("missing", 0) + missing
    return pairs, state


def viterbi_exact(pairs):
    """Decoder of the channel coding specification: costs, start offset, tie
    rule, sliding trace-back of 120 steps from the smallest metric committing
    64 bits, and a final trace-back from state 0. Soft values favour 1 when
    positive. Returns every bit, tail bits included."""
    metric = [0] + [VIT_START_OFFSET] * (coding.CONV_STATES - 1)
    decisions = []
    bits = {}
    committed = 0

    def trace_back(state, last):
        found = {}
        for k in range(last, committed - 1, -1):
            found[k] = state >> 5
            state = ((state << 1) & (coding.CONV_STATES - 1)) | decisions[k][state]
        return found

    for k, (soft_position, soft_polarity) in enumerate(pairs):
        updated = [0] * coding.CONV_STATES
        chosen = [0] * coding.CONV_STATES
        for following in range(coding.CONV_STATES):
            bit = following >> 5
            best = None
            for leaving in (0, 1):
                state = ((following << 1) & (coding.CONV_STATES - 1)) | leaving
                position, polarity = coding.CONV_TABLE[state][bit]
                cost = (-soft_position if position else soft_position) + \
                       (-soft_polarity if polarity else soft_polarity)
                candidate = metric[state] + cost
                if best is None or candidate < best:
                    best = candidate
                    chosen[following] = leaving
            updated[following] = best
        metric = updated
        decisions.append(chosen)
        last = k == len(pairs) - 1
        if last:
            bits.update(trace_back(0, k))
            committed = k + 1
        elif k + 1 - committed == VIT_WINDOW:
            start = min(range(coding.CONV_STATES), key=lambda s: metric[s])
            found = trace_back(start, k)
            for index in range(committed, committed + VIT_COMMIT):
                bits[index] = found[index]
            committed += VIT_COMMIT
    return [bits[k] for k in range(len(pairs))]


def path_cost(pairs, bits):
    """Cost of the coded sequence of decided bits, tail included."""
    position, polarity = coding.conv_encode(bits[:len(bits) - coding.CONV_TAIL])
    return sum((-s if p else s) + (-t if q else t)
               for (s, t), p, q in zip(pairs, position, polarity))


def coded_errors(pairs, bits):
    """Hard decisions of soft pairs against the coded bits of the sent bits."""
    position, polarity = coding.conv_encode(bits)
    wrong = erased = 0
    for (s, t), p, q in zip(pairs, position, polarity):
        for value, sent in ((s, p), (t, q)):
            if value == 0:
                erased += 1
            elif (value > 0) != bool(sent):
                wrong += 1
    return wrong, erased


def compare_list(name, expected, seen, notes):
    if len(expected) != len(seen):
        notes.append(f"{name}: {len(seen)} values, model {len(expected)}")
        return False
    for index, (a, b) in enumerate(zip(expected, seen)):
        if a != b:
            count = sum(x != y for x, y in zip(expected, seen))
            notes.append(f"{name}: {count} of {len(seen)} differ, first at {index}: "
                         f"model {a}, design {b}")
            return False
    return True


def check_frame_stages(frame, sent, failures, summary):
    label = frame["label"]
    tx = sent.get(label)
    if tx is None:
        failures.append(f"{label}: data receiver record without its TX record")
        return
    config = frame_config(tx)
    payload = config["payload"]
    notes = []
    verdict = sent.get("_class", {}).get(label)
    where = f"{label} ({verdict})" if verdict else label

    # Blocks as the design framed them
    blocks = []
    for first, last, position, polarity in frame["vit_in"]:
        if first:
            blocks.append([])
        if blocks:
            blocks[-1].append((position, polarity))
    outputs = []
    current = []
    for bit, last in frame["vit_out"]:
        current.append(bit)
        if last:
            outputs.append(current)
            current = []
    if not blocks:
        if any(start[2] for start in frame["start"]):
            print(f"{where}: cancelled at the SFD, no data received")
        else:
            failures.append(f"{where}: no Viterbi input traced")
        return

    # PHR soft values, Viterbi and CRC
    model_pairs, state = model_soft_pairs(frame, config, air.RATE_LOW, air.PHR_SYMBOLS)
    soft_ok = compare_list("PHR soft pairs", [p[:2] for p in model_pairs], blocks[0], notes)
    sent_phr = air.phr_bits(len(payload), config["rate"])
    wrong, erased = coded_errors(blocks[0], sent_phr)
    summary["coded"] += 2 * len(blocks[0])
    summary["coded_wrong"] += wrong
    summary["erased"] += erased
    model_bits = viterbi_exact(blocks[0])
    vit_ok = compare_list("PHR Viterbi bits", model_bits, outputs[0] if outputs else [], notes)
    ml_bits = list(coding.viterbi_decode([-p for p, _ in blocks[0]],
                                         [-q for _, q in blocks[0]]))
    phr_bits = (outputs[0] if outputs else model_bits)[:32]
    phr_good = coding.crc16(phr_bits) == 0
    phr_sent_equal = list(phr_bits) == list(sent_phr)
    if ml_bits != list(phr_bits) and path_cost(blocks[0], ml_bits + [0] * 6) < \
            path_cost(blocks[0], list(phr_bits) + [0] * 6):
        notes.append("PHR: the design's bits cost more than the maximum-likelihood path")
    verdicts = [r for r in frame["results"] if any(r[:4])]
    results = verdicts[-1] if verdicts else [0] * 7
    phr_valid, phr_err, done, pay_err, rx_len, rx_rate, rs_fixed = results
    if phr_err == phr_good or phr_valid != phr_good:
        notes.append(f"PHR verdict: model CRC {'good' if phr_good else 'error'}, design "
                     f"PHR valid {phr_valid} error {phr_err}")
    elif phr_good and (rx_len, rx_rate) != (coding.bits_to_int(phr_bits[:10]), phr_bits[10]):
        notes.append(f"PHR fields: model LEN {coding.bits_to_int(phr_bits[:10])} RATE "
                     f"{phr_bits[10]}, design {rx_len} and {rx_rate}")
    summary["phr"] += 1
    summary["phr_err"] += not phr_good
    line = (f"{where}: PHR coded bits {wrong} wrong and {erased} erased of {2 * len(blocks[0])}, "
            f"CRC {'good' if phr_good else 'error'}, bits {'equal to' if phr_sent_equal else 'differ from'} "
            f"those sent, soft {'exact' if soft_ok else 'DIFFER'}, Viterbi "
            f"{'exact' if vit_ok else 'DIFFER'}")

    # Payload
    if phr_good and len(blocks) > 1:
        length = coding.bits_to_int(phr_bits[:10])
        rate = air.RATE_HIGH if phr_bits[10] else air.RATE_LOW
        count = air.payload_symbols(length)
        if rate == air.RATE_HIGH:
            state["level"] >>= 2
        pay_pairs, state = model_soft_pairs(frame, config, rate, count, state=state)
        pay_soft_ok = compare_list("payload soft pairs", [p[:2] for p in pay_pairs],
                                   blocks[1], notes)
        sent_bits = air.payload_bits(payload)
        pwrong, perased = coded_errors(blocks[1], sent_bits)
        summary["coded"] += 2 * len(blocks[1])
        summary["coded_wrong"] += pwrong
        summary["erased"] += perased
        pay_bits = outputs[1] if len(outputs) > 1 else []
        model_pay = viterbi_exact(blocks[1])
        pay_vit_ok = compare_list("payload Viterbi bits", model_pay, pay_bits, notes)
        decided = (pay_bits or model_pay)[:len(pay_bits or model_pay) - coding.CONV_TAIL]
        bit_errors = sum(int(a) != int(b) for a, b in zip(decided, sent_bits))

        # RS input is the decided bits in 6-bit symbols
        symbols = coding.bits_to_symbols(decided)
        rs_symbols = [s for _, _, s in frame["rs_in"]]
        rs_in_ok = compare_list("RS input symbols", symbols, rs_symbols, notes)
        data_symbols = math.ceil(8 * (length + 2) / 6)
        model_data, counts, failed = coding.rs_decode(rs_symbols, data_symbols)
        design_data = [s for s, _, _, _ in frame["rs_out"]]
        rs_out_ok = compare_list("RS output symbols", model_data, design_data, notes)
        design_status = [(fail, nerr) for _, last, fail, nerr in frame["rs_out"] if last]
        model_status = [(1, 0) if c is None else (0, c) for c in counts]
        rs_status_ok = compare_list("RS block status", model_status, design_status, notes)
        message = coding.symbols_to_bits(design_data)[:8 * (length + 2)]
        crc_good = coding.crc16(message) == 0
        model_pay_err = failed or not crc_good
        if done != 1 or pay_err != model_pay_err:
            notes.append(f"payload verdict: model error {model_pay_err}, design done {done} "
                         f"PAY_ERR {pay_err}")
        corrected = sum(c or 0 for c in counts)
        with_done = sorted({r[6] for r in frame["results"] if r[2]})
        if with_done != [corrected]:
            notes.append(f"dem_rs_fixed while dem_done: model {corrected}, design {with_done}")
        register = sent.get("_rs_corr", {}).get(label)
        if register is not None and register != corrected:
            notes.append(f"RS_CORR: model {corrected}, design {register}")
        octets = coding.bits_to_octets(message[:8 * length])
        words = [int.from_bytes(octets[4 * w:4 * w + 4].ljust(4, b"\0"), "little")
                 for w in range(math.ceil(length / 4))]
        compare_list("RX buffer words", list(enumerate(words)), [tuple(b) for b in frame["buffer"]],
                     notes)
        summary["pay"] += 1
        summary["pay_err"] += model_pay_err
        summary["rs_fixed"] += corrected
        summary["rs_failed"] += sum(c is None for c in counts)
        line += (f"; payload coded bits {pwrong} wrong and {perased} erased of "
                 f"{2 * len(blocks[1])}, {bit_errors} decoded bits wrong, RS "
                 f"{['failed' if c is None else c for c in counts]}, CRC "
                 f"{'good' if crc_good else 'error'}, soft {'exact' if pay_soft_ok else 'DIFFER'}, "
                 f"Viterbi {'exact' if pay_vit_ok else 'DIFFER'}, RS "
                 f"{'exact' if rs_in_ok and rs_out_ok and rs_status_ok else 'DIFFER'}")
    if state.get("missing"):
        notes.append(f"{state['missing']} despreading samples outside the traced stream")
    if not state["schedule"].compare(frame, notes):
        line += ", weight renewals DIFFER"
    print(line)
    for note in notes:
        failures.append(f"{where}: {note}")


def stages_main(out, busy=False):
    """Every traced frame stage by stage. With busy set, the run must also
    have given the decoders work: coded-bit errors, an RS correction and a
    payload that the design decoded."""
    path = os.path.join(out, "e2e_trace.txt")
    failures = []
    frames, sent = read_stage_trace(path)
    summary = dict.fromkeys(["phr", "phr_err", "pay", "pay_err", "coded", "coded_wrong",
                             "erased", "rs_fixed", "rs_failed"], 0)
    if not frames:
        failures.append("no data receiver record in the trace (run with +demtrace)")
    for frame in frames:
        check_frame_stages(frame, sent, failures, summary)
    sigma = sent.get("_sigma", {})
    amplitude = sent.get("_amplitude", {})
    if sigma and amplitude:
        label = next(iter(sigma))
        print(f"noise sigma {sigma[label]:.2f} per component, path amplitude "
              f"{amplitude.get(label, 0):.2f}, per-sample SNR "
              f"{data.snr_db(amplitude.get(label, 0), sigma[label]):.1f} dB")
    print(f"{len(frames)} frames: {summary['phr_err']} PHR CRC errors, {summary['pay']} payloads "
          f"decoded, {summary['pay_err']} with an error, {summary['rs_fixed']} RS symbols "
          f"corrected, {summary['rs_failed']} RS blocks failed, coded bits "
          f"{summary['coded_wrong']} wrong and {summary['erased']} erased of {summary['coded']}")
    if busy and not (summary["coded_wrong"] and summary["rs_fixed"] and summary["pay"]):
        failures.append("the noise level gave the decoders no work (coded-bit errors, RS "
                        "corrections and a decoded payload are all needed)")
    for failure in failures:
        print(f"FAIL {failure}")
    print("check_data --stages: " + ("PASS" if not failures else f"{len(failures)} failures"))
    return 1 if failures else 0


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
    if "--stages" in sys.argv:
        arguments = [a for a in sys.argv[1:] if not a.startswith("--")]
        sys.exit(stages_main(arguments[0] if arguments else os.environ.get("OUT", "."),
                             busy="--busy" in sys.argv))
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else os.environ.get("OUT", ".")))
