# ============================================================================
# check_tx.py : pulse port dump against the air-format model
# ============================================================================
"""Usage: python3 -m nvu_model.check_tx <test output folder>"""

import sys

import numpy as np

from . import air, seq

STS_FIELD = {0: 0, 1: 1, 2: 2, 3: 4}


# ----------------------------------------------------------------------------
# Dump parsing
# ----------------------------------------------------------------------------

def parse_frame(fields):
    words = {"id": int(fields[1])}
    i = 2
    while i < len(fields):
        key = fields[i]
        if key == "code":
            words["code"] = [int(v, 16) for v in fields[i + 1:i + 9]]
            i += 9
        elif key in ("key", "iv"):
            words[key] = [int(v, 16) for v in fields[i + 1:i + 5]]
            i += 5
        elif key in ("sfd", "frame"):
            words[key] = int(fields[i + 1], 16)
            i += 2
        else:
            words[key] = int(fields[i + 1])
            i += 2
    return words


def read_dump(path):
    events = []
    pulses = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            kind = fields[0]
            if kind == "P":
                pulses.append((int(fields[1]), int(fields[2]), int(fields[3])))
            elif kind in ("C", "E", "S", "F", "B", "T", "A", "Z", "R", "END"):
                events.append(fields)
    if not events or events[-1][0] != "END":
        raise SystemExit(f"{path}: dump incomplete, no END line")
    return events, pulses


def words_value(words):
    value = 0
    for i, word in enumerate(words):
        value |= word << (32 * i)
    return value


def frame_config(record, buffer_words):
    code_length = 127 if record["code_len"] else 31
    sfd_length = 16 if record["sfd_len"] else 8
    config = {
        "prf": air.PRF_HIGH if record["prf"] else air.PRF_LOW,
        "code": air.table_elements(record["code"], code_length),
        "psr": record["psr"],
        "sfd": air.table_elements([record["sfd"]], sfd_length),
        "sts_segments": STS_FIELD[record["sts"]],
        "sts_key": words_value(record["key"]),
        "sts_iv": words_value(record["iv"]),
        "sts_frame": record["frame"],
        "rate": air.RATE_HIGH if record["rate"] else air.RATE_LOW,
        "payload": None,
    }
    if record["payload"]:
        data = b"".join(word.to_bytes(4, "little") for word in buffer_words)
        config["payload"] = list(data[:record["tx_len"]])
    return config


# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------

def field_name(places, n):
    if n < places["rmarker"]:
        return "SHR"
    if places["phr"] is None or n < places["phr"]:
        return "STS"
    return "PHR" if n < places["payload"] else "payload"


class Checker:
    def __init__(self):
        self.errors = []
        self.origin = {}

    def fail(self, text):
        self.errors.append(text)

    def run(self, path):
        events, pulses = read_dump(path)
        observed = np.array(pulses, dtype=np.int64).reshape(-1, 3)

        sync = None
        frames = []
        buffers = {}
        stamps = {}
        aborts = {}
        resets = []
        edges = {"tx": []}
        for fields in events:
            kind = fields[0]
            if kind == "S":
                sync = (int(fields[1]), int(fields[2]))
            elif kind == "C":
                sync = (int(fields[1]), 0)
            elif kind == "Z":
                resets.append(int(fields[1]))
                sync = None
            elif kind == "F":
                record = parse_frame(fields)
                record["sync"] = sync
                frames.append(record)
            elif kind == "B":
                buffers[int(fields[1])] = [int(v, 16) for v in fields[2:]]
            elif kind == "T":
                stamps.setdefault(int(fields[1]), {})[fields[2]] = int(fields[3])
            elif kind == "A":
                aborts.setdefault(int(fields[1]), []).append(int(fields[2]))
            elif kind == "E" and fields[2] == "tx":
                edges["tx"].append((int(fields[1]), int(fields[3])))

        expected_keys = []
        expected_values = []
        optional_keys = []
        optional_values = []
        compared = 0
        for record in frames:
            compared += self.check_frame(record, buffers, stamps, aborts, resets, edges,
                                         expected_keys, expected_values, optional_keys,
                                         optional_values)

        self.compare(observed, expected_keys, expected_values, optional_keys, optional_values)
        return len(frames), compared, len(observed)

    def check_frame(self, record, buffers, stamps, aborts, resets, edges, expected_keys,
                    expected_values, optional_keys, optional_values):
        ident = record["id"]
        ctrl = record["ctrl"]
        if record["sync"] is None:
            self.fail(f"frame {ident}: no time base since the last reset")
            return 0
        sync_cycle, sync_time = record["sync"]
        write_time = seq.wrap(sync_time + (ctrl - sync_cycle) * seq.UNITS_PER_CYCLE)

        config = frame_config(record, buffers.get(ident, []))
        stream, rmarker_index = air.frame(config)
        schedule = seq.tx_schedule(rmarker_index, write_time, bool(record["delayed"]),
                                   record["dx"], record["ant_tx"])
        if schedule["late"] != bool(record["late"]):
            self.fail(f"frame {ident}: bench and model disagree on late, model {schedule['late']}")
        if schedule["late"]:
            return 0

        # place every nonzero sample
        index = np.nonzero(stream)[0]
        first_cycle = sync_cycle + seq.signed_difference(schedule["first"], sync_time) // 1024
        first_lane = (schedule["first"] // seq.UNITS_PER_SAMPLE) % seq.LANES
        position = first_lane + index
        cycles = first_cycle + position // seq.LANES
        lanes = position % seq.LANES
        values = stream[index].astype(np.int64)
        last_cycle = first_cycle + (first_lane + len(stream) - 1) // seq.LANES

        # cut by reset or abort
        cut_hard = min([z for z in resets if z > ctrl], default=None)
        cut_soft = min([a for a in aborts.get(ident, []) if a >= ctrl], default=None)
        required = np.ones(len(index), dtype=bool)
        optional = np.zeros(len(index), dtype=bool)
        truncated = False
        if cut_soft is not None and cut_soft <= last_cycle:
            truncated = True
            optional = (cycles >= cut_soft) & (cycles <= cut_soft + seq.ABORT_BOUND)
            required = cycles < cut_soft
        if cut_hard is not None and cut_hard <= last_cycle:
            truncated = True
            required &= cycles < cut_hard
            optional &= cycles < cut_hard
        keys = cycles * seq.LANES + lanes
        places = air.layout(config)
        for key, n in zip(keys.tolist(), index.tolist()):
            self.origin[key] = (ident, n, field_name(places, n))
        expected_keys.append(keys[required])
        expected_values.append(values[required])
        optional_keys.append(keys[optional])
        optional_values.append(values[optional])

        # enable and timestamp of whole frames
        if not truncated:
            rises = [c for c, v in edges["tx"] if v == 1 and c >= ctrl]
            falls = [c for c, v in edges["tx"] if v == 0 and c >= ctrl]
            if not rises or rises[0] != first_cycle:
                self.fail(f"frame {ident}: afe_tx_en rise expected at {first_cycle}, "
                          f"seen {rises[:1]}")
            if not falls or falls[0] != last_cycle + 1:
                self.fail(f"frame {ident}: afe_tx_en fall expected at {last_cycle + 1}, "
                          f"seen {falls[:1]}")
            stamp = stamps.get(ident)
            if stamp is not None:
                seen = stamp.get("tx_ts_lo", 0) | (stamp.get("tx_ts_hi", 0) << 32)
                if seen != schedule["tx_ts"]:
                    self.fail(f"frame {ident}: TX_TS expected {schedule['tx_ts']:#012x}, "
                              f"seen {seen:#012x}")
            else:
                self.fail(f"frame {ident}: TX_TS not read")
        return int(required.sum())

    def compare(self, observed, expected_keys, expected_values, optional_keys, optional_values):
        keys = np.concatenate(expected_keys) if expected_keys else np.zeros(0, np.int64)
        values = np.concatenate(expected_values) if expected_values else np.zeros(0, np.int64)
        spare_keys = np.concatenate(optional_keys) if optional_keys else np.zeros(0, np.int64)
        spare_values = (np.concatenate(optional_values) if optional_values
                        else np.zeros(0, np.int64))
        if len(np.unique(keys)) != len(keys):
            self.fail("frames overlap on the pulse port")
        expected = dict(zip(keys.tolist(), values.tolist()))
        spare = dict(zip(spare_keys.tolist(), spare_values.tolist()))
        seen = {}
        for cycle, lane, value in observed.tolist():
            seen[cycle * seq.LANES + lane] = value

        shown = 0
        for key, value in sorted(expected.items()):
            got = seen.get(key, 0)
            if got != value:
                if shown < 20:
                    ident, n, field = self.origin[key]
                    self.fail(f"cycle {key // 8} lane {key % 8} (frame {ident} sample {n}, {field}): "
                              f"expected {value:+d}, seen {got:+d}")
                shown += 1
        for key, got in sorted(seen.items()):
            if key in expected:
                continue
            if spare.get(key) == got:
                continue
            if shown < 20:
                self.fail(f"cycle {key // 8} lane {key % 8}: expected 0 (outside a frame), "
                          f"seen {got:+d}")
            shown += 1
        if shown:
            self.fail(f"{shown} samples differ")
            summary = {}
            for key, value in expected.items():
                if seen.get(key, 0) != value:
                    ident, _, field = self.origin[key]
                    summary[(ident, field)] = summary.get((ident, field), 0) + 1
            for (ident, field), count in sorted(summary.items()):
                self.fail(f"frame {ident} {field}: {count} expected pulses missing or wrong")


def main(argv):
    if len(argv) != 2:
        raise SystemExit(__doc__)
    checker = Checker()
    frames, compared, observed = checker.run(f"{argv[1]}/ports.txt")
    for text in checker.errors:
        print(f"check_tx: {text}")
    print(f"check_tx: {frames} frames, {compared} nonzero samples expected, {observed} seen")
    if checker.errors:
        print("check_tx: FAILED")
        return 1
    if frames == 0:
        print("check_tx: FAILED, no frame in the dump")
        return 1
    print("check_tx: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
