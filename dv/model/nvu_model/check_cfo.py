# ============================================================================
# check_cfo.py : offset fit of the nvu_cfo unit bench against the model
# ============================================================================

import os
import sys

from . import cfo


def frames(path):
    """Split the trace into frames of (begin, loads, takes, result) and the drift records.

    Drift records, all cycles of the unit clock:
      capture <cycle>                              reference capture
      acc <first> <last> <weight>                  delayed cycles entering the CIR, inclusive
      slip <cycle> <sign>                          cfo_slip high, +1 REPEAT, -1 SKIP
      rmarker <cycle> <segments> <r_m> <res_mean> <res_sts>
      drift <valid> <cfo_drift_rx> <cfo_drift_sts>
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
                           "capture": None, "acc": [], "slips": {}, "rmarker": None,
                           "drift": None}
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
            elif fields[0] in ("rmarker", "drift") and current is not None:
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
    rmarker, segments, res_rmarker, res_mean, res_sts = frame["rmarker"]
    sets.sts_cycles(rmarker, segments)
    return sets.terms(ppm_fit, rmarker, res_rmarker, res_mean, res_sts)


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


def main(folder, drift_required=False):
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
    if checked == 0:
        print("no frame in the trace")
        failures += 1
    print(f"{checked} frames checked, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    arguments = [a for a in sys.argv[1:] if not a.startswith("--")]
    sys.exit(main(arguments[0], "--drift" in sys.argv[1:]))
