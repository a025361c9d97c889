# ============================================================================
# check_cir.py : post-check of the nvu_cir unit bench trace
# ============================================================================

import os
import sys

from . import cir

# ----------------------------------------------------------------------------
# Trace columns, one row per cycle
# ----------------------------------------------------------------------------
COLUMNS = ("cycle rst_n valid tag i0 i1 i2 i3 i4 i5 i6 i7 q0 q1 q2 q3 q4 q5 q6 q7 "
           "start acc_time freeze resume confirm cancel slip slip_dir slip_lane abort "
           "fp_done pub_en rd addr prf code_len shift idle dsp_valid dsp_tap dsp_i dsp_q "
           "dsp_done dsp_buf acc_count skip_count sat pub_valid defer ready rdata_i "
           "rdata_q").split()
COL = {name: index for index, name in enumerate(COLUMNS)}

DONE_BOUND = 1100
READ_LAT = 3
MAX_REPORTS = 20


class Checker:
    def __init__(self, test, seed):
        self.test = test
        self.seed = seed
        self.errors = []
        self.coverage = set()
        self.checks = 0
        self.code = 0
        self.reset_state()

    def fail(self, cycle, what, expected, seen):
        self.errors.append(f"TEST FAILED: {self.test}, seed {self.seed}, cycle {cycle}, "
                           f"{what}: expected {expected}, seen {seen}")

    def expect(self, cycle, what, expected, seen):
        self.checks += 1
        if expected != seen:
            self.fail(cycle, what, expected, seen)

    # ------------------------------------------------------------------------
    # State after reset
    # ------------------------------------------------------------------------
    def reset_state(self):
        self.idle = True
        self.idle_at = {}
        self.acc = None
        self.stage = "idle"
        self.dsp = None
        self.pending = None
        self.published = None
        self.working = 0
        self.pub_valid = False
        self.ram = [dict(), dict()]
        self.read_busy_until = -1
        self.reads = {}
        self.counts = (0, 0)
        self.count_events = []
        self.count_loose = None
        self.count_blind_until = -1
        self.sat = False
        self.sat_free = False
        self.defer_pulses = set()
        self.confirm_cycle = None
        self.bounded = False
        self.last_slip_position = None

    # ------------------------------------------------------------------------
    # Output checks of one cycle
    # ------------------------------------------------------------------------
    def check_outputs(self, c, row):
        if c in self.idle_at:
            self.idle = self.idle_at.pop(c)
        if row[COL["dsp_done"]] and self.stage == "dsp":
            self.idle = True
        self.expect(c, "cir_idle", int(self.idle), row[COL["idle"]])
        self.expect(c, "cir_pub_valid", int(self.pub_valid), row[COL["pub_valid"]])
        self.expect(c, "cir_slip_defer", int(c in self.defer_pulses), row[COL["defer"]])
        self.defer_pulses.discard(c)

        # host read return
        expected = self.reads.pop(c, None)
        self.expect(c, "cir_host_ready", int(expected is not None), row[COL["ready"]])
        if expected is not None:
            self.coverage.add("host_read")
            self.expect(c, "cir_host_rdata", expected,
                        (row[COL["rdata_i"]], row[COL["rdata_q"]]))

        # symbol counts
        while self.count_events and self.count_events[0][0] <= c:
            self.counts = self.count_events.pop(0)[1:]
        seen = (row[COL["acc_count"]], row[COL["skip_count"]])
        if c > self.count_blind_until:
            if self.count_loose is not None and c >= self.count_loose[0]:
                self.checks += 1
                if seen not in self.count_loose[1]:
                    self.fail(c, "symbol counts after stop", sorted(self.count_loose[1]), seen)
            else:
                self.expect(c, "symbol counts", self.counts, seen)

        # sticky saturation
        if c > self.count_blind_until:
            if self.sat_free:
                if row[COL["sat"]]:
                    self.sat = True
            else:
                self.expect(c, "cir_sat", int(self.sat), row[COL["sat"]])

        self.check_stream(c, row)

    def check_stream(self, c, row):
        valid = row[COL["dsp_valid"]]
        done = row[COL["dsp_done"]]
        if valid:
            if self.stage == "wait":
                self.begin_despread(c, row)
            if self.stage != "dsp":
                self.fail(c, "cir_dsp_valid outside a despread", 0, 1)
                return
            dsp = self.dsp
            tap = row[COL["dsp_tap"]]
            self.expect(c, "cir_dsp_tap order", dsp["next"], tap)
            self.expect(c, "cir_dsp_buf", dsp["buffer"], row[COL["dsp_buf"]])
            if 0 <= tap < len(dsp["taps"]):
                want = tuple(dsp["taps"][tap])
                self.expect(c, f"tap {tap} (N={dsp['symbol']}, shift {dsp['shift']})",
                            want, (row[COL["dsp_i"]], row[COL["dsp_q"]]))
                self.ram[dsp["buffer"]][tap] = want
            dsp["next"] = tap + 1
            dsp["last_cycle"] = c
            if self.reads_active(c):
                self.coverage.add("host_read_during_despread")
        if done:
            if self.stage != "dsp":
                self.fail(c, "cir_dsp_done outside a despread", 0, 1)
                return
            dsp = self.dsp
            self.expect(c, "taps before cir_dsp_done", dsp["symbol"], dsp["next"])
            self.expect(c, "last tap to cir_dsp_done", c - 1, dsp["last_cycle"])
            self.expect(c, "cir_dsp_buf at done", dsp["buffer"], row[COL["dsp_buf"]])
            if dsp["bounded"]:
                self.checks += 1
                if c - dsp["confirm"] > DONE_BOUND:
                    self.fail(c, "confirm to cir_dsp_done", f"<= {DONE_BOUND}",
                              c - dsp["confirm"])
                self.coverage.add("done_bound")
            if dsp["saturated"]:
                self.coverage.add("saturation")
            self.sat = self.sat or dsp["saturated"]
            self.sat_free = False
            self.pending = dsp
            self.stage = "idle"
            self.coverage.add("despread")

    def reads_active(self, c):
        return any(when - READ_LAT <= c <= when for when in self.reads)

    def begin_despread(self, c, row):
        acc = self.acc
        if not acc.stopped:
            self.fail(c, "despread before the accumulation stopped", "stopped", "running")
        code = cir.code_elements(self.code, acc.length)
        taps, saturated = cir.despread(acc.result(), code, acc.spread, acc.symbol,
                                       row[COL["shift"]])
        self.pending = None
        self.dsp = {
            "taps": taps, "saturated": saturated, "symbol": acc.symbol,
            "buffer": self.working, "next": 0, "last_cycle": None, "shift": row[COL["shift"]],
            "confirm": self.confirm_cycle, "bounded": self.bounded,
        }
        self.sat_free = saturated
        self.stage = "dsp"

    # ------------------------------------------------------------------------
    # Input processing of one cycle
    # ------------------------------------------------------------------------
    def apply_inputs(self, c, row):
        get = lambda name: int(row[COL[name]])

        # host reads and publishing use the state of this cycle
        if get("rd") and c > self.read_busy_until:
            self.read_busy_until = c + READ_LAT
            address = get("addr")
            value = (0, 0)
            if self.published is not None and address < self.published["symbol"]:
                value = self.ram[self.published["buffer"]].get(address, None)
                if value is None:
                    self.fail(c, "model read of an unwritten tap", "written", address)
                    value = (0, 0)
            self.reads[c + READ_LAT] = value
            if self.published is None:
                self.coverage.add("host_read_unpublished")

        if get("abort"):
            self.feed_samples_only(c, row)
            self.abort(c)
            return

        if get("fp_done"):
            if self.pending is not None and get("pub_en"):
                self.published = self.pending
                self.working = 1 - self.pending["buffer"]
                self.pub_valid = True
                self.coverage.add("publish")
            elif self.pending is not None:
                self.coverage.add("fp_done_without_pub_en")
            else:
                self.coverage.add("fp_done_ignored")
            self.pending = None

        if get("start"):
            if self.idle:
                self.accept_start(c, row)
            else:
                self.coverage.add("start_while_busy")
                if self.stage in ("wait", "dsp"):
                    self.coverage.add("start_during_despread")

        if self.stage == "acc" and get("cancel"):
            self.feed_samples_only(c, row)
            self.coverage.add("cancel")
            self.stop_counts(c)
            self.idle_at[c + 2] = True
            self.stage = "idle"
            self.acc = None
        elif self.stage in ("acc", "wait") and not self.acc.stopped:
            self.feed(c, row)

    def accept_start(self, c, row):
        self.acc = cir.Accumulation(row[COL["prf"]], row[COL["code_len"]],
                                    row[COL["acc_time"]], row[COL["tag"]])
        self.stage = "acc"
        self.idle_at[c + 1] = False
        self.counts = (0, 0)
        self.count_events = []
        self.count_loose = None
        self.count_blind_until = c + 1
        self.sat = False
        self.sat_free = False
        self.last_slip_position = None
        self.coverage.add(f"mode_{self.acc.symbol}")

    def feed(self, c, row):
        acc = self.acc
        get = lambda name: int(row[COL[name]])
        if not get("valid"):
            return

        slip = (get("slip_lane"), get("slip_dir")) if get("slip") else None
        was_stopping = acc.stopping
        lanes_i = [int(v) for v in row[COL["i0"]:COL["i0"] + 8]]
        lanes_q = [int(v) for v in row[COL["q0"]:COL["q0"] + 8]]
        before = len(acc.applied_slips)
        pulses = len(acc.defer_pulses)
        events = len(acc.count_events)
        starts = len(acc.symbol_starts)
        acc.feed(c, get("tag"), lanes_i, lanes_q, slip, get("freeze"), get("resume"),
                 get("confirm"))

        for event in acc.count_events[events:]:
            self.count_events.append(event)
        for pulse in acc.defer_pulses[pulses:]:
            self.defer_pulses.add(pulse)
            self.coverage.add("slip_deferred_or_dropped")
        for slip_cycle, lane, direction, position in acc.applied_slips[before:]:
            if position is None:
                continue
            name = "skip" if direction == cir.SKIP else "repeat"
            self.coverage.add(f"slip_{name}_lane{lane}")
            if position % acc.period in (0, 1, acc.period - 1):
                self.coverage.add("slip_at_wrap")
            if position < acc.period and lane == 0 and direction == cir.REPEAT:
                self.coverage.add("slip_lane0_repeat_first_pass")
            self.last_slip_position = position
        previous = acc.symbol_starts[starts - 1][2] if starts else None
        for _, number, accumulates in acc.symbol_starts[starts:]:
            if previous is False and accumulates:
                self.coverage.add("freeze_resume")
            if previous is True and not accumulates:
                last = getattr(self, "last_slip_position", None)
                if last is not None and number * acc.symbol - 16 <= last < number * acc.symbol:
                    self.coverage.add("slip_before_freeze")
            previous = accumulates

        if get("confirm") and not was_stopping:
            self.confirm_cycle = c
            positions_passed = acc.position + 1 >= acc.period
            self.bounded = (acc.symbol in (254, 508) and not acc.current_accumulates
                            and positions_passed)
        if acc.stopping:
            self.stage = "wait"

    def feed_samples_only(self, c, row):
        """Samples of a cancel or abort cycle, so a symbol start in it is known."""
        if self.stage in ("acc", "wait") and self.acc is not None and not self.acc.stopped:
            quiet = list(row)
            for name in ("freeze", "resume", "confirm", "slip"):
                quiet[COL[name]] = 0
            self.feed(c, quiet)

    def stop_counts(self, c):
        """Counts after a cancel or abort; symbol starts near it may go either way."""
        sure = [e for e in self.count_events if e[0] < c]
        near = [e for e in self.count_events if c <= e[0] <= c + 2]
        base = sure[-1][1:] if sure else self.counts
        allowed = {base} | {e[1:] for e in near}
        self.count_events = sure
        self.count_loose = (c, allowed)

    def abort(self, c):
        self.coverage.add(f"abort_{self.stage}")
        if self.stage in ("acc", "wait", "dsp"):
            self.stop_counts(c)
        if self.stage == "dsp":
            dsp = self.dsp
            self.sat_free = True if dsp["saturated"] else self.sat_free
        self.stage = "idle"
        self.acc = None
        self.pending = None
        self.idle_at[c + 1] = True

    # ------------------------------------------------------------------------
    # Whole trace
    # ------------------------------------------------------------------------
    def run(self, rows, codes):
        code_index = 0
        previous_reset = True
        for row in rows:
            c = int(row[COL["cycle"]])
            while code_index < len(codes) and codes[code_index][0] <= c:
                self.code = codes[code_index][1]
                code_index += 1
            if not row[COL["rst_n"]]:
                self.reset_state()
                self.expect(c, "cir_pub_valid in reset", 0, row[COL["pub_valid"]])
                self.expect(c, "cir_sat in reset", 0, row[COL["sat"]])
                self.expect(c, "counts in reset", (0, 0),
                            (row[COL["acc_count"]], row[COL["skip_count"]]))
                if not previous_reset:
                    self.coverage.add("reset")
                previous_reset = True
                continue
            if previous_reset and row[COL["rd"]]:
                self.coverage.add("read_after_reset")
            previous_reset = False
            self.check_outputs(c, row)
            self.apply_inputs(c, row)
        if self.stage in ("wait", "dsp"):
            self.fail(c, "trace ended inside a despread", "cir_dsp_done", "none")


# ----------------------------------------------------------------------------
# Entry point
# ----------------------------------------------------------------------------

def load(folder):
    path = os.path.join(folder, "cir_trace.txt")
    header = {}
    codes = []
    rows = []
    with open(path) as trace:
        for line in trace:
            if line.startswith("#"):
                key, _, value = line[1:].strip().partition(" ")
                header[key] = value
            elif line.startswith("code"):
                _, cycle, value = line.split()
                codes.append((int(cycle), int(value, 16)))
            elif line.strip():
                rows.append([int(v) for v in line.split()])
    return header, codes, rows


def main(folder):
    try:
        header, codes, rows = load(folder)
    except (OSError, ValueError) as error:
        print(f"TEST FAILED: cir trace unreadable: {error}")
        return 1
    test = header.get("test", "?")
    seed = header.get("seed", "?")
    if not rows or "end" not in header:
        print(f"TEST FAILED: {test}, seed {seed}, trace empty or cut short")
        return 1

    checker = Checker(test, seed)
    try:
        checker.run(rows, codes)
    except (ValueError, IndexError, KeyError) as error:
        checker.errors.append(f"TEST FAILED: {test}, seed {seed}, model error: {error!r}")

    missing = sorted(set(header.get("require", "").split()) - checker.coverage)
    for item in missing:
        checker.errors.append(f"TEST FAILED: {test}, seed {seed}, case not reached: {item}")

    for line in checker.errors[:MAX_REPORTS]:
        print(line)
    if len(checker.errors) > MAX_REPORTS:
        print(f"... {len(checker.errors) - MAX_REPORTS} more mismatches")
    print(f"{test}: {len(rows)} cycles, {checker.checks} checks, "
          f"covered: {' '.join(sorted(checker.coverage))}")
    if checker.errors:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else os.environ.get("OUT", ".")))
