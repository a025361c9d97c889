# ============================================================================
# check_sfd.py : SFD port trace against the tracker model
# ============================================================================

import os
import sys

from . import sfd

CORR_LAT = 68
DELAY_CYC = 96
TAG_MOD = 1 << 30
SAMPLE_MOD = 1 << 33
PHASE_HUNT = 7
PHASE_END = 13
WINDOW_TAPS = 32
CENTRE_TAP = 16
SEARCH_LEAD = 2
MODE_CYC = 3
PROJ_CYC = 7
COMMAND_CYC = 10
COMMAND_SLACK = 1
COMMIT_CYC = 11
VERDICT_CYC = 9
RMARKER_MOVE_CYC = 2
START_CYC = 24
CHECK_CYC = 16
RESTART_SEARCH_CYC = 2
SAT = 1 << 23


def signed(value, modulus):
    value %= modulus
    return value - modulus if value >= modulus // 2 else value


def sat24(value):
    return max(min(value, SAT - 1), -SAT)


def shifted(projection):
    return (sat24(int(projection.real) >> 8), sat24(int(projection.imag) >> 8))


# ----------------------------------------------------------------------------
# Trace
# ----------------------------------------------------------------------------

class Device:
    def __init__(self):
        self.stream = {}
        self.tags = {}
        self.events = []
        self.projections = []


def load(folder):
    """Devices of the trace and the test line."""
    devices = {}
    head = {}
    label = "-"
    with open(os.path.join(folder, "e2e_trace.txt")) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            kind = words[0]
            if kind == "#test":
                head = {"test": words[1], **dict(zip(words[2::2], words[3::2]))}
            elif kind in ("#send", "#sfdcase"):
                label = words[1]
            elif kind == "#end":
                head["end"] = True
            elif kind == "X":
                device = devices.setdefault(int(words[1]), Device())
                values = [int(v) for v in words[2:]]
                cycle, tag, valid = values[:3]
                device.stream[cycle] = (tag, valid, values[3::2], values[4::2])
                device.tags.setdefault(tag, cycle)
            elif kind == "E":
                device = devices.setdefault(int(words[1]), Device())
                device.events.append((int(words[2]), int(words[3]), words[4],
                                      [int(v, 16) if words[4] == "detect" and k in (3, 4)
                                       else int(v) for k, v in enumerate(words[5:], 1)],
                                      label))
            elif kind == "Q":
                device = devices.setdefault(int(words[1]), Device())
                values = [int(v) for v in words[2:]]
                device.projections.append(tuple(values))
    return head, devices


class Report:
    def __init__(self, head):
        self.prefix = f"{head.get('test', '?')}, seed {head.get('seed', '?')}"
        self.errors = []
        self.checks = 0

    def expect(self, where, what, expected, seen):
        self.checks += 1
        if expected != seen:
            self.errors.append(f"TEST FAILED: {self.prefix}, {where}, {what}: expected "
                               f"{expected}, seen {seen}")


# ----------------------------------------------------------------------------
# Runs of the unit
# ----------------------------------------------------------------------------

def runs_of(device):
    """Detections that the unit accepts, each with the cycle and cause of its end."""
    runs = []
    current = None
    for cycle, tag, kind, values, label in sorted(device.events, key=lambda e: e[0]):
        if current is None:
            if kind == "detect" and values[0] == PHASE_HUNT:
                current = {"detect": cycle, "values": values, "label": label, "end": None,
                           "cause": None, "det": 0}
            continue
        if kind == "detcfg" and cycle == current["detect"]:
            current["det"] = values[0]
            continue
        if kind == "lead" and cycle == current["detect"]:
            current["lead"] = values
            continue
        if cycle <= current["detect"]:
            continue
        if kind in ("confirm", "cancel", "abort", "abandon"):
            current["end"], current["cause"] = cycle, kind
        elif kind == "phase" and not PHASE_HUNT <= values[0] <= PHASE_END:
            current["end"], current["cause"] = cycle, "phase exit"
        if current["end"] is not None:
            runs.append(current)
            current = None
    if current is not None:
        current["end"] = max(device.stream, default=current["detect"])
        current["cause"] = "trace end"
        runs.append(current)
    return runs


class Replay:
    """Windows of one run placed by the rules of the tracking window."""

    def __init__(self, device, run):
        self.device = device
        self.detect = run["detect"]
        _, peak_time, self.config, self.table, long_sfd, prf, long_code, self.cir_peak = \
            run["values"]
        self.count = 16 if long_sfd else 8
        self.symbol = (2 if prf else 4) * (127 if long_code else 31)
        self.peak = (peak_time >> 7) % SAMPLE_MOD
        self.det = run.get("det", 0)
        rate, acq_m = run["lead"]
        self.lead = sfd.window_lead(rate, acq_m, self.symbol)
        self.end = run["end"]
        self.slips = [(cycle, (8 * (tag + CORR_LAT) + values[1]) % SAMPLE_MOD,
                       -1 if values[0] else 1)
                      for cycle, tag, kind, values, _ in device.events
                      if kind == "slip" and self.detect < cycle <= self.end]
        self.coarse = sorted((cycle, values[0]) for cycle, _, kind, values, _ in device.events
                             if kind == "coarse" and cycle <= self.end)

    def tag(self, cycle):
        entry = self.device.stream.get(cycle)
        return None if entry is None or not entry[1] else entry[0]

    def cycle_of(self, tag):
        """First cycle of the run whose correlator output carries the tag."""
        cycle = self.device.tags.get(tag % TAG_MOD)
        return cycle if cycle is not None and cycle >= self.detect else None

    def first_start(self, start=None, cycle=None):
        """First window of a grid: after the detection, or from a re-centre candidate."""
        if start is None:
            start = (self.peak + self.lead - CENTRE_TAP + self.symbol) % SAMPLE_MOD
            cycle = self.detect + 2
        while True:
            tag = self.tag(cycle)
            if tag is None:
                return None
            if signed((start >> 3) - tag, TAG_MOD) >= SEARCH_LEAD:
                return start
            start = (start + self.symbol) % SAMPLE_MOD
            cycle += 1

    def coarse_seen(self, cycle):
        """cfo_coarse_done high in a cycle after the detection, up to cycle."""
        level = 0
        for at, value in self.coarse:
            if at > cycle:
                break
            if at > self.detect and value:
                return True
            level = value
        return bool(level) and cycle > self.detect

    def windows(self, until=None, start=None, applied=frozenset(), with_slips=False):
        """(start, taps, end cycle) of every window captured before the run ends, from the
        first window of the detection or from a given start, with the set of slips applied
        to the window as a fourth item when with_slips is set.

        A slip moves every window whose tap 16 lies at or after its sample time;
        until is the last arrival cycle of the slips taken, the run's end by default.
        A grid given by its start has the slips of applied in it already.
        centre_skips holds, per window, whether a SKIP hit its own tap 16, which
        is what sfd_rmarker_skip says of the window that gives the RMARKER.
        """
        if start is None:
            start = self.first_start()
        if start is None:
            return []
        last = self.end if until is None else until
        pending = sorted((s, step, cycle) for cycle, s, step in self.slips
                         if cycle <= last and (s, step, cycle) not in applied)
        done = set(applied)
        result = []
        self.centre_skips = []
        while True:
            centre_skip = False
            for slip in list(pending):
                if signed(start + CENTRE_TAP - slip[0], SAMPLE_MOD) >= 0:
                    centre, centre_skip = sfd.marker_after_slip(
                        (start + CENTRE_TAP) % SAMPLE_MOD, centre_skip, slip[0], slip[1],
                        SAMPLE_MOD)
                    start = (centre - CENTRE_TAP) % SAMPLE_MOD
                    pending.remove(slip)
                    done.add(slip)
            self.centre_skips.append(centre_skip)
            first_tag = start >> 3
            cycles = [self.cycle_of(first_tag + k) for k in range(5)]
            if any(c is None for c in cycles) or any(self.tag(c) is None for c in cycles):
                result.append((start, None, None, frozenset(done))[:4 if with_slips else 3])
                return result
            taps = []
            for t in range(WINDOW_TAPS):
                sample = start + t
                entry = self.device.stream[cycles[(sample >> 3) - first_tag]]
                lane = sample & 7
                taps.append(complex(entry[2][lane], entry[3][lane]))
            result.append((start, taps, cycles[4], frozenset(done))[:4 if with_slips else 3])
            if cycles[4] > self.end:
                return result
            start = (start + self.symbol) % SAMPLE_MOD


# ----------------------------------------------------------------------------
# Model against the ports
# ----------------------------------------------------------------------------

def check_run(device_index, device, run, report):
    """Projections, preamble ends, commit, verdict and RMARKER of one run."""
    replay = Replay(device, run)
    where = f"frame {run['label']} (device {device_index}, detection in cycle {run['detect']})"
    windows = replay.windows(with_slips=True)
    if not windows or windows[0][1] is None:
        report.expect(where, "first window in the traced correlator stream", "present",
                      "missing")
        return None

    # model over the windows, DIFF until the coarse word is loaded, each re-centre
    # starting a new grid
    expected = []
    checks = []
    grid = (None, frozenset())
    grid_cycle = run["detect"]
    recentres = 0
    previous = None
    while True:
        events = []
        tracker = None
        first = None
        restart = None
        for index, (start, taps, end, applied) in enumerate(windows):
            if taps is None:
                break
            if restart is not None:
                # a window whose capture has started by the re-centre is dropped, unless its
                # projection has left by the re-centre cycle
                capture = replay.cycle_of((start >> 3) + 1)
                if capture is None or capture > restart["cycle"]:
                    restart["next"] = (start, applied)
                    break
                if end + PROJ_CYC <= restart["cycle"]:
                    expected.append((end + PROJ_CYC, 1, *shifted(tracker.project(taps)), index,
                                     "window before the re-centre"))
                continue
            if tracker is None and not replay.coarse_seen(end + MODE_CYC):
                if previous is not None:
                    projection = sfd.projection(previous, taps, diff=True)
                    expected.append((end + PROJ_CYC, 0, *shifted(projection), index, "DIFF"))
                previous = taps
                continue
            if tracker is None:
                first = index
                tracker = sfd.Tracker(replay.table, replay.count, replay.config,
                                      previous or [0j] * WINDOW_TAPS, det=replay.det,
                                      symbol=replay.symbol, recentres=recentres)
                if previous is None:
                    tracker.taps = 0
            projection = tracker.project(taps)
            if tracker.taps:
                expected.append((end + PROJ_CYC, int(tracker.symbol >= 0), *shifted(projection),
                                 index, f"template symbol {tracker.symbol + 1}"))
            marks = len(tracker.events)
            outcome = tracker.step(taps)
            for _, kind in tracker.events[marks:]:
                events.append((kind, index, end))
                if kind in ("pass", "restart", "abandon"):
                    checks.append((end + CHECK_CYC, kind))
            if outcome is not None:
                if outcome[0] == "restart":
                    restart = {"cycle": end + CHECK_CYC, "peak": outcome[1]}
                    continue
                break
        if restart is None or "next" not in restart:
            break

        # re-centre on the template peak, the held slips kept
        following, applied = restart["next"]
        candidate = (following + restart["peak"] - CENTRE_TAP) % SAMPLE_MOD
        start = replay.first_start(candidate, restart["cycle"] + RESTART_SEARCH_CYC)
        if start is None:
            break
        grid = (start, applied)
        grid_cycle = restart["cycle"]
        windows = replay.windows(start=start, applied=applied, with_slips=True)
        recentres += 1
        previous = None

    # check verdicts against sfd_check_pass, sfd_restart and sfd_abandon
    traced_checks = [(cycle, kind) for cycle, _, kind, _, _ in device.events
                     if kind in ("pass", "restart", "abandon")
                     and run["detect"] < cycle <= run["end"]]
    report.expect(where, "detection check verdicts (cycle, output)",
                  [c for c in checks if c[0] <= run["end"]], traced_checks)

    # projections in order while the run lasts
    verdict_cycle = next((end + VERDICT_CYC for kind, _, end in events
                          if kind in ("confirm", "cancel")), None)
    last = verdict_cycle if verdict_cycle is not None else run["end"]
    seen = [p for p in device.projections if run["detect"] < p[0] <= last + 1]
    wanted = [e for e in expected if e[0] <= last]
    for k, item in enumerate(wanted):
        cycle, template, value_i, value_q, index, name = item
        got = seen[k] if k < len(seen) else None
        report.expect(f"{where}, window {index} ({name})",
                      "projection (cycle, sfd_proj_tpl, sfd_proj_i, sfd_proj_q)",
                      (cycle, template, value_i, value_q), got)
        if got != (cycle, template, value_i, value_q):
            break
    report.checks += 1
    if len(seen) > len(wanted) + 1:
        report.errors.append(f"TEST FAILED: {report.prefix}, {where}, projections: expected "
                             f"{len(wanted)} and at most one after the verdict, seen {len(seen)}")

    if tracker is None:
        report.expect(where, "template start (FIRST update) before the run ends", "started",
                      f"no coarse load seen, run ended by {run['cause']}")
        return None

    # preamble ends against sfd_acc_freeze and sfd_acc_resume
    traced = [(cycle, kind) for cycle, _, kind, _, _ in device.events
              if kind in ("freeze", "resume") and run["detect"] < cycle <= run["end"]]
    model = [(kind, index, end) for kind, index, end in events if kind in ("freeze", "resume")]
    # the CIR start of the last window grid, after the latest re-centre
    start_event = next(((cycle, values[0]) for cycle, _, kind, values, _ in device.events
                        if kind == "start" and grid_cycle < cycle <= run["end"]), None)
    # a verdict empties the command queue, and the trace ends with the run
    cutoff = verdict_cycle if verdict_cycle is not None else run["end"] + 1
    issues = [command_cycle(replay, start_event, windows, index, end)
              for _, index, end in model]
    model = [(*m, issue) for m, issue in zip(model, issues) if issue is None or issue < cutoff]
    for k, (kind, index, end, issue) in enumerate(model):
        name = f"window {index} (template symbol {index - first})"
        got = traced[k] if k < len(traced) else None
        if got is None or got[1] != kind:
            report.expect(f"{where}, {name}", f"CIR command {k}", kind,
                          got[1] if got else "none")
            break
        report.checks += 1
        if issue is not None and abs(got[0] - issue) > COMMAND_SLACK:
            report.errors.append(f"TEST FAILED: {report.prefix}, {where}, {name}, "
                                 f"sfd_acc_{kind}: expected cycle {issue} within "
                                 f"{COMMAND_SLACK}, seen {got[0]}")
    extra = traced[len(model):]
    report.expect(where, "CIR commands beyond the model's preamble ends", [],
                  [f"{kind} in cycle {cycle}" for cycle, kind in extra])

    # CIR start
    start_model = expected_start(replay, windows, first)
    if start_model is None:
        report.expect(where, "CIR start search on the traced stream", "decided", "no decision")
    else:
        time, decided = start_model
        latest = windows[first][2] + MODE_CYC + START_CYC
        report.expect(where, f"sfd_acc_time, search decided in cycle {decided}", time,
                      start_event[1] if start_event else None)
        report.checks += 1
        if start_event and not decided <= start_event[0] <= latest:
            report.errors.append(f"TEST FAILED: {report.prefix}, {where}, sfd_acc_start: "
                                 f"expected cycle {decided} to {latest}, seen {start_event[0]}")

    # commit, verdict and RMARKER
    commit = next(((index, end) for kind, index, end in events if kind == "commit"), None)
    verdict = next(((kind, index, end) for kind, index, end in events
                    if kind in ("confirm", "cancel")), None)
    traced_commit = [(cycle, values[0], values[1] if len(values) > 1 else None)
                     for cycle, _, kind, values, _ in device.events
                     if kind == "commit" and run["detect"] < cycle <= run["end"]]
    traced_verdict = [(cycle, kind) for cycle, _, kind, _, _ in device.events
                      if kind in ("confirm", "cancel") and run["detect"] < cycle <= run["end"]]
    if commit is not None and commit[1] + COMMIT_CYC <= run["end"]:
        index, end = commit
        committed = index - first
        name = (f"window {index} (template symbol {committed}, SFD symbol "
                f"{replay.count - 2} of a start at template symbol "
                f"{committed - replay.count + 2})")
        report.expect(f"{where}, {name}", "sfd_commit cycle", [end + COMMIT_CYC],
                      [cycle for cycle, _, _ in traced_commit])
        marker_index = index + 2
        at_commit, skip_at_commit = marker_state_at(replay, marker_index, end + COMMIT_CYC,
                                                    grid) or (None, None)
        if traced_commit:
            report.expect(f"{where}, {name}", "sfd_rmarker at the commit", at_commit,
                          traced_commit[0][1])
            if traced_commit[0][2] is not None:
                report.expect(f"{where}, {name}", "sfd_rmarker_skip at the commit",
                              skip_at_commit, traced_commit[0][2])
    else:
        report.expect(where, "sfd_commit cycles", [], [cycle for cycle, _, _ in traced_commit])

    if verdict is not None and verdict[2] + VERDICT_CYC <= run["end"]:
        kind, index, end = verdict
        name = f"window {index} (last SFD symbol, template symbol {index - first})"
        report.expect(f"{where}, {name}", "verdict", [(end + VERDICT_CYC, kind)],
                      traced_verdict)
        if kind == "confirm":
            final, final_skip = marker_state_at(replay, index + 1, end + VERDICT_CYC,
                                                grid) or (None, None)
            settled = end + VERDICT_CYC + RMARKER_MOVE_CYC
            report.expect(f"{where}, {name}", "sfd_rmarker after the confirmation", final,
                          marker_after(device, settled))
            if marker_after(device, settled, 1) is not None:
                report.expect(f"{where}, {name}", "sfd_rmarker_skip after the confirmation",
                              final_skip, marker_after(device, settled, 1))
    elif run["cause"] in ("confirm", "cancel"):
        report.expect(where, "verdict", "none before the run ends",
                      f"{run['cause']} in cycle {run['end']}")
    elif run["cause"] == "phase exit":
        # the exit cancels an open accumulation in the next cycle
        after = [(cycle, kind) for cycle, _, kind, _, _ in device.events
                 if kind in ("confirm", "cancel") and run["detect"] < cycle <= run["end"] + 1]
        report.expect(where, f"verdict after the phase exit in cycle {run['end']}",
                      [(run["end"] + 1, "cancel")] if start_event else [], after)
    else:
        report.expect(where, "verdict", [], traced_verdict)

    return {"label": run["label"], "outcome": verdict[0] if verdict else run["cause"],
            "windows": len([w for w in windows if w[1] is not None]),
            "preamble ends": sum(1 for kind, _, _ in events if kind == "freeze"),
            "commit": None if commit is None else commit[0] - first,
            "rule": "soft" if sfd.config_fields(replay.config)[4] else "mismatch"}


def expected_start(replay, windows, first):
    """sfd_acc_time and the cycle of the decision by the CIR start search.

    The search starts in the cycle after the FIRST update with tap 0 of the
    next window's CIR symbol and adds N per cycle until a candidate is taken.
    Slips held at the start or arriving before the decision move the time.
    """
    if first + 1 >= len(windows) or windows[first][2] is None:
        return None
    search = windows[first][2] + MODE_CYC + 1
    cycle = search
    following = (windows[first + 1][0] + CENTRE_TAP) % SAMPLE_MOD
    candidate = (following - replay.cir_peak) % SAMPLE_MOD
    for _ in range(START_CYC):
        tag = replay.tag(cycle)
        if tag is None:
            return None
        stream = tag + CORR_LAT
        lead = signed((candidate >> 3) - stream, TAG_MOD)
        earlier = [s for at, s, _ in replay.slips if at < cycle]
        behind = (lead <= -3 and not any(at == cycle - 1 for at, _, _ in replay.slips)
                  and all(signed(candidate - s, SAMPLE_MOD) > 2 for s in earlier))
        if lead >= 4 - DELAY_CYC and (lead >= 4 or behind):
            moves = sum(step for at, s, step in replay.slips
                        if at < cycle and (at >= search or signed(s - following, SAMPLE_MOD) > 0))
            return (candidate + moves) % SAMPLE_MOD, cycle
        candidate = (candidate + replay.symbol) % SAMPLE_MOD
        cycle += 1
    return None


def marker_at(replay, window_index, cycle, grid=(None, frozenset())):
    """RMARKER time from the window start of the symbol after the SFD, with the slips
    that arrived up to cycle, on the grid of the latest re-centre."""
    state = marker_state_at(replay, window_index, cycle, grid)
    return None if state is None else state[0]


def marker_state_at(replay, window_index, cycle, grid=(None, frozenset())):
    """sfd_rmarker and sfd_rmarker_skip as marker_at places them."""
    windows = replay.windows(until=cycle, start=grid[0], applied=grid[1])
    if window_index >= len(windows):
        return None
    start = windows[window_index][0]
    return ((start + CENTRE_TAP) % SAMPLE_MOD) << 7, int(replay.centre_skips[window_index])


def marker_after(device, cycle, field=0):
    """sfd_rmarker as it stands in the cycle, or with field 1 sfd_rmarker_skip, which is
    None when the trace does not carry it."""
    value = None
    for at, _, kind, values, _ in sorted(device.events, key=lambda e: e[0]):
        if at > cycle:
            break
        if kind in ("rmarker", "commit", "confirm", "cancel"):
            value = values[field] if field < len(values) else None
    return value


def command_cycle(replay, start_event, windows, index, end):
    """Cycle of a freeze or resume decided on window index.

    The command leaves two cycles after the delayed stream carries tap 0 of the
    decided CIR symbol, the window start plus 16 less CFG_CIR_PEAK, or in the
    cycle after the decision when that sample has already passed, so that the
    CIR applies it from the next symbol. A slip between tap 0 and the window
    centre moves the CIR grid but not the window, so a cycle of slack is allowed.
    """
    if start_event is None:
        return None
    sample = (windows[index][0] + CENTRE_TAP - replay.cir_peak) % SAMPLE_MOD
    carried = replay.cycle_of((sample >> 3) + DELAY_CYC - CORR_LAT)
    decision = end + COMMAND_CYC - 1
    if carried is None or carried <= decision:
        return decision + 1
    return carried + 2


def main(folder):
    try:
        head, devices = load(folder)
    except (OSError, ValueError, IndexError) as error:
        print(f"TEST FAILED: SFD trace unreadable in {folder}: {error}")
        return 1
    report = Report(head)
    if not head.get("end"):
        print(f"TEST FAILED: {report.prefix}, trace cut short")
        return 1
    summaries = []
    for device_index, device in sorted(devices.items()):
        for run in runs_of(device):
            summary = check_run(device_index, device, run, report)
            if summary is not None:
                summaries.append(summary)
    for summary in summaries:
        commit = summary["commit"]
        where = "none" if commit is None else f"at template symbol {commit}"
        print(f"{summary['label']}: {summary['rule']} rule, {summary['windows']} windows, "
              f"{summary['preamble ends']} preamble ends, commit {where}, {summary['outcome']}")
    for line in report.errors[:20]:
        print(line)
    print(f"check_sfd: {len(summaries)} runs, {report.checks} checks")
    if report.errors or not summaries:
        if not summaries:
            print(f"TEST FAILED: {report.prefix}, no SFD run in the trace")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else os.environ.get("OUT", ".")))
