# ============================================================================
# check_cfo.py : offset fit of the nvu_cfo unit bench against the model
# ============================================================================

import copy
import os
import sys

from . import cfo


def frames(path):
    """Split the trace into frames of (begin, loads, takes, result) and the drift records.

    Drift records, all cycles of the unit clock:
      capture <cycle>                              reference capture
      acc <first> <last> <weight>                  delayed cycles entering the CIR, inclusive
      slip <cycle> <sign> [<lane>]                 cfo_slip high, +1 REPEAT, -1 SKIP
      rmarker <cycle> <segments> <r_m> <res_mean> <res_sts> [<lane> <skip>]
      drift <valid> <cfo_drift_rx> <cfo_drift_sts>

    The lane of a slip is cfo_slip_lane, and the lane and skip of the RMARKER
    are sfd_rmarker[9:7] and sfd_rmarker_skip. Each is 0 when not traced.
    """
    out = []
    current = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            values = [int(v) for v in fields[1:]]
            if fields[0] == "begin":
                current = {"begin": values, "loads": [], "takes": [], "result": None,
                           "capture": None, "acc": [], "slips": {}, "lanes": {},
                           "rmarker": None, "drift": None}
                out.append(current)
            elif fields[0] == "load" and current is not None:
                current["loads"].append(values)
            elif fields[0] == "take" and current is not None:
                current["takes"].append(values)
            elif fields[0] == "result" and current is not None:
                current["result"] = values
            elif fields[0] == "capture" and current is not None:
                current["capture"] = values[0]
            elif fields[0] == "acc" and current is not None:
                current["acc"].append(values)
            elif fields[0] == "slip" and current is not None:
                current["slips"][values[0]] = values[1]
                current["lanes"][values[0]] = values[2] if len(values) > 2 else 0
            elif fields[0] == "rmarker" and current is not None:
                current["rmarker"] = values + [0, 0][len(values) - 5:]
            elif fields[0] == "drift" and current is not None:
                current[fields[0]] = values
            else:
                raise ValueError(f"unparsed trace line: {line.strip()}")
    return out


def expected(frame):
    begin_cycle, begin_word = frame["begin"]
    words = cfo.Words(begin_cycle, begin_word)
    for cycle, word in frame["loads"]:
        if cycle > begin_cycle:
            words.load(cycle, word)
    fit = cfo.Fit()
    for cycle, source, angle, weight_h, weight_g in frame["takes"]:
        fit.add(source, cycle, angle, words, (weight_h, weight_g))
    return fit.ppm()


def expected_drift(frame, ppm_fit):
    """(cfo_drift_rx, cfo_drift_sts) of the model, or None without the records."""
    if frame["capture"] is None or frame["rmarker"] is None:
        return None
    sets = cfo.DriftSets(frame["capture"], frame["slips"])
    for first, last, weight in frame["acc"]:
        for cycle in range(first, last + 1):
            sets.accumulate(cycle, weight)
    rmarker, segments, res_rmarker, res_mean, res_sts, lane, skip = frame["rmarker"][:7]
    sets.sts_cycles(rmarker, segments)
    return sets.terms(ppm_fit, rmarker, res_rmarker, res_mean, res_sts, lane, skip,
                      frame["lanes"])


# The angle of an update leaves the CORDIC 19 cycles after its source and its load follows 22 cycles
# after the source (section 6.3 of the Offset Tracker Specification)
UPDATE_LOAD_CYCLES = 3


def check_loop(index, frame, symbol):
    """Every NCO load of a tracking frame against the loop model from its coarse load.

    The loop is replayed from the traced coarse word with the traced update angles. A load that
    follows no update is a fit load, and a fit load that meets an update replaces it.
    """
    begin_cycle, begin_word = frame["begin"]
    loads = [(cycle, word) for cycle, word in frame["loads"] if cycle > begin_cycle]
    takes = sorted(frame["takes"])
    if not loads or not takes:
        return True
    norm = cfo.MODES[symbol][1]
    loop = cfo.Loop(loads[0][1] % cfo.NCO_MOD, wide=cfo.MODES[symbol][4])
    words = cfo.Words(begin_cycle, begin_word)
    words.load(*loads[0])
    fit = cfo.Fit()
    reference_seen = False
    taken = 0
    fit_loads = 0
    failures = 0
    for cycle, word in loads[1:]:
        updated = None
        while taken < len(takes) and takes[taken][0] + UPDATE_LOAD_CYCLES <= cycle:
            take_cycle, source, angle, weight_h, weight_g = takes[taken]
            fit.add(source, take_cycle, angle, words, (weight_h, weight_g))
            if source == cfo.SOURCE_STS and not reference_seen:
                reference_seen = True
            elif take_cycle + UPDATE_LOAD_CYCLES == cycle:
                updated = copy.deepcopy(loop)
                updated.update(cfo.signed(angle, 16), norm if source == cfo.SOURCE_BLOCK
                               else cfo.STS_NORM)
            else:
                loop.update(cfo.signed(angle, 16), norm if source == cfo.SOURCE_BLOCK
                            else cfo.STS_NORM)
            taken += 1
        words.load(cycle, word)
        if updated is not None and updated.word == word % cfo.NCO_MOD:
            loop = updated
            continue
        quotient = fit.quotient()
        if quotient is not None and cfo.fit_word(fit.reference, quotient) == word % cfo.NCO_MOD:
            loop.load_fit(fit.reference, quotient)
            fit_loads += 1
            continue
        expected = updated.word if updated is not None else None
        print(f"frame {index}: load in cycle {cycle}: word {word}, model update "
              f"{None if expected is None else cfo.signed(expected, 24)}, fit word "
              f"{None if quotient is None else cfo.signed(cfo.fit_word(fit.reference, quotient), 24)}")
        failures += 1
        if updated is not None:
            loop = updated
    # One fit load after the close with a slope, and one after the preamble in a frame with STS
    preamble = cfo.Fit()
    for take_cycle, source, angle, weight_h, weight_g in takes:
        if source == cfo.SOURCE_BLOCK:
            preamble.add(source, take_cycle, angle, words, (weight_h, weight_g))
    with_sts = any(take[1] == cfo.SOURCE_STS for take in takes)
    expected_loads = int(fit.quotient() is not None)
    expected_loads += int(with_sts and preamble.quotient() is not None)
    if fit_loads != expected_loads:
        failures += 1
    print(f"frame {index}: {len(loads) - 1} loop loads, {fit_loads} of them fit loads "
          f"(model {expected_loads}): {'ok' if failures == 0 else 'MISMATCH'}")
    return failures == 0


def check_drift(index, frame, model, required):
    """Drift terms of one frame. Without a drift line it fails only when required."""
    if frame["drift"] is None:
        if required:
            print(f"frame {index}: no drift line")
        return not required
    terms = expected_drift(frame, model)
    valid, drift_rx, drift_sts = frame["drift"]
    if terms is None:
        print(f"frame {index}: drift terms traced without capture or RMARKER records")
        return False
    ok = valid == 1 and (drift_rx, drift_sts) == terms
    print(f"frame {index}: drift terms model {terms}, seen ({drift_rx}, {drift_sts}) "
          f"(valid {valid}): {'ok' if ok else 'MISMATCH'}")
    return ok


def main(folder, drift_required=False, symbol=None):
    path = os.path.join(folder, "fit_trace.txt")
    checked = 0
    failures = 0
    for index, frame in enumerate(frames(path)):
        if frame["result"] is None:
            print(f"frame {index}: no result line")
            failures += 1
            continue
        valid, fit_ppm, cfo_ppm, _ = frame["result"]
        model = expected(frame)
        checked += 1
        if model is None:
            ok = valid == 0
        else:
            ok = valid == 1 and fit_ppm == model and cfo_ppm == model
        print(f"frame {index}: {len(frame['takes'])} updates, model {model}, "
              f"fit {fit_ppm} (valid {valid}), CFO_PPM {cfo_ppm}: {'ok' if ok else 'MISMATCH'}")
        failures += 0 if ok else 1
        failures += 0 if check_drift(index, frame, model, drift_required) else 1
        if symbol is not None:
            failures += 0 if check_loop(index, frame, symbol) else 1
    if checked == 0:
        print("no frame in the trace")
        failures += 1
    print(f"{checked} frames checked, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    arguments = [a for a in sys.argv[1:] if not a.startswith("--")]
    loop_symbol = next((int(a.split("=", 1)[1]) for a in sys.argv[1:] if a.startswith("--loop=")),
                       None)
    sys.exit(main(arguments[0], "--drift" in sys.argv[1:], loop_symbol))
