#!/usr/bin/env python3
# ============================================================================
# test_drift_check.py : drift-term post-check on frames without a fit slope
# ============================================================================

import copy
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import cfo, check_e2e, seq  # noqa: E402

failures = []

# Frame hunt9 of range_short_n62_p32_s8 (seed courser): 12 template projections, no STS
SYMBOL = 62
RMARKER = 35504128
DEVICE = 1
NCO = 53


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def frame(hold=0, projections=12, parts=0, marker=1, mean=0, drift_rx=None, ppm=None,
          residual=None, fp=None):
    """A trace and a received record whose fields agree with the residual fallback."""
    term = cfo.drift_fallback(marker, mean)
    line = {"cycle": 34804, "rmarker": RMARKER, "marker_seen": 1, "res_marker": marker,
            "res_mean": mean, "res_sts": 0, "drift_rx": term if drift_rx is None else drift_rx,
            "drift_sts": term, "template_projections": projections, "sts_parts": parts}
    config = {"hold": str(hold), "scale": "0"}
    trace = {"head": {"test": "drift_check", "prf": "1", "code": "0", "psr": "32"},
             "config": config, "configs": {"hunt9": config}, "drift": {DEVICE: [line]},
             "frames": {"hunt9": {"sfd": "0000f473"}}}
    record = {"label": "hunt9", "done": "1", "device": str(DEVICE), "rmarker": str(RMARKER),
              "cfo_nco": str(NCO), "peak_tap": "48", "slips": "0", "acc": "3", "skipped": "1",
              "ppm": "0.000000", "cfo_ppm": str(cfo.ppm_fixed(NCO) if ppm is None else ppm),
              "fp": fp, "residual": str(term // 8 if residual is None else residual)}
    return trace, record


def errors_of(trace, record):
    report = check_e2e.Report(trace["head"], "self-test")
    checked = check_e2e.check_drift_term(trace, record, report, SYMBOL)
    return checked, report.checks, report.errors


# ----------------------------------------------------------------------------
# Which frames have no slope
# ----------------------------------------------------------------------------
# N = 62 takes blocks of 8 projections, so 15 leave one block and 16 two.
config = {"hold": "0"}
line = {"template_projections": 15, "sts_parts": 0}
expect("15 projections at N = 62", check_e2e.slope_absent(config, line, 62) is not None,
       "classified as fitted")
line = {"template_projections": 16, "sts_parts": 0}
expect("16 projections at N = 62", check_e2e.slope_absent(config, line, 62) is None,
       "classified as without slope")
line = {"template_projections": 3, "sts_parts": 2}
expect("two STS partial sums", check_e2e.slope_absent(config, line, 62) is None,
       "classified as without slope")
line = {"template_projections": 1, "sts_parts": 0}
expect("one projection at N = 508", check_e2e.slope_absent(config, line, 508) is not None,
       "classified as fitted")
line = {"template_projections": 2, "sts_parts": 0}
expect("two projections at N = 508", check_e2e.slope_absent(config, line, 508) is None,
       "classified as without slope")
line = {"template_projections": 400, "sts_parts": 32}
expect("HOLD frame", check_e2e.slope_absent({"hold": "1"}, line, 62) is not None,
       "classified as fitted")
expect("untraced frame", check_e2e.slope_absent(config, None, 62) is None,
       "classified as without slope")

# ----------------------------------------------------------------------------
# A consistent frame passes
# ----------------------------------------------------------------------------
# r_m one step above the mean gives 8/1024 sample, one time unit in RX_TS, as in hunt9.
checked, count, errors = errors_of(*frame())
expect("consistent frame", checked == "fallback" and count == 3 and not errors,
       f"{checked}, {count} checks, {errors}")
checked, count, errors = errors_of(*frame(hold=1, projections=400, parts=32, marker=-40,
                                          mean=-3))
expect("consistent HOLD frame", checked == "fallback" and count == 3 and not errors,
       f"{checked}, {count} checks, {errors}")

# The same RX_TS in a frame with two blocks is held to the fit form at CFO_PPM
# (-0.12 unit), so the fallback never stands in for a fitted frame.
checked, count, errors = errors_of(*frame(projections=16))
expect("frame with two blocks", checked == "fitted" and len(errors) == 1,
       f"{checked}, {count} checks, {errors}")
checked, count, errors = errors_of(*frame(projections=16, residual=0))
expect("frame with two blocks at the fit form", checked == "fitted" and not errors,
       f"{checked}, {count} checks, {errors}")

# With the traced first path the single rounding is modelled.
index = 8 * 6223 + 3
term = cfo.drift_fallback(1, 0)
rounded = (seq.round_to_unit(seq.arrival_offset(index, term, 48)) - seq.index_register(index)
           + 128 * 48)
checked, count, errors = errors_of(*frame(fp={"fp_index": index}, residual=rounded))
expect("consistent frame with the traced first path", checked and not errors, f"{errors}")

# ----------------------------------------------------------------------------
# Wrong values fail
# ----------------------------------------------------------------------------
# A design that kept the fit form at CFO_PPM would show 0 in RX_TS.
cases = {
    "RX_TS with the fit form in place of the fallback": frame(residual=0),
    "RX_TS one unit beyond the fallback": frame(residual=2),
    "cfo_drift_rx one LSB off the fallback": frame(drift_rx=term + 1),
    "cfo_drift_rx of the fit form": frame(drift_rx=-1),
    "CFO_PPM one LSB off P of CFO_NCO": frame(ppm=cfo.ppm_fixed(NCO) + 1),
    "RX_TS off the single rounding of the traced first path":
        frame(fp={"fp_index": index}, residual=rounded + 1),
}
for what, (trace, record) in cases.items():
    checked, count, errors = errors_of(trace, record)
    expect(what, checked == "fallback" and len(errors) == 1, f"{count} checks, {errors}")

trace, record = frame()
trace["drift"][DEVICE][0]["marker_seen"] = 0
checked, count, errors = errors_of(trace, record)
expect("residual at the RMARKER not taken", checked and len(errors) == 1, f"{errors}")

trace, record = frame(residual=0)
missing = copy.deepcopy(trace)
missing["drift"] = {}
checked, count, errors = errors_of(missing, record)
expect("frame without the drift line", checked == "fitted" and len(errors) == 1, f"{errors}")

missing["configs"]["hunt9"] = {"hold": "1", "scale": "0"}
checked, count, errors = errors_of(missing, record)
expect("HOLD frame without the drift line", checked == "fallback" and len(errors) == 2,
       f"{errors}")

trace, record = frame()
record["rmarker"] = str(RMARKER + 1024)
checked, count, errors = errors_of(trace, record)
expect("drift line of another RMARKER", checked == "fitted" and errors and "traced" in errors[0],
       f"{errors}")

for line in failures[:20]:
    print(f"FAIL {line}")
print(f"test_drift_check: {len(failures)} failures")
sys.exit(1 if failures else 0)
