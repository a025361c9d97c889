# ============================================================================
# check_cfo.py : offset fit of the nvu_cfo unit bench against the model
# ============================================================================

import os
import sys

from . import cfo


def frames(path):
    """Split the trace into frames of (begin, loads, takes, result)."""
    out = []
    current = None
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            values = [int(v) for v in fields[1:]]
            if fields[0] == "begin":
                current = {"begin": values, "loads": [], "takes": [], "result": None}
                out.append(current)
            elif fields[0] == "load" and current is not None:
                current["loads"].append(values)
            elif fields[0] == "take" and current is not None:
                current["takes"].append(values)
            elif fields[0] == "result" and current is not None:
                current["result"] = values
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


def main(folder):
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
    if checked == 0:
        print("no frame in the trace")
        failures += 1
    print(f"{checked} frames checked, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
