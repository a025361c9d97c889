#!/usr/bin/env python3
# ============================================================================
# test_dem_weights.py : rake weight renewal model of the data receiver
# ============================================================================

import math
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import data, pulse  # noqa: E402

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def path_template(position, scale=3000, phase=0.6):
    rotation = complex(math.cos(phase), math.sin(phase))
    return [complex(round(scale * float(pulse.pulse(t - position)) * rotation.real),
                    round(scale * float(pulse.pulse(t - position)) * rotation.imag))
            for t in range(data.TEMPLATE_TAPS)]


# ----------------------------------------------------------------------------
# Fingers, shift and the scan set
# ----------------------------------------------------------------------------
template = path_template(16.3)
taps, shift, scan = data.rake_fingers(template)
expect("four strongest taps", sorted(taps) == [15, 16, 17, 18], f"{taps}")
largest = max(max(abs(int(template[t].real)), abs(int(template[t].imag))) for t in taps)
expect("shift is the smallest that fits 8 bits", largest < 1 << (7 + shift)
       and (shift == 0 or largest >= 1 << (6 + shift)), f"shift {shift}, largest {largest}")
tied = [0j] * data.TEMPLATE_TAPS
for t in (3, 9, 20, 25, 30):
    tied[t] = complex(100, -100)
expect("a tie keeps the lower taps", data.rake_fingers(tied)[0] == [3, 9, 20, 25],
       f"{data.rake_fingers(tied)[0]}")

# ----------------------------------------------------------------------------
# Displacement and interpolation step
# ----------------------------------------------------------------------------
expect("D limited", (data.displacement(400, 0), data.displacement(-400, 0),
                     data.displacement(30, -20)) == (255, -256, 50), "")
for d, want in ((0, (0, 0)), (3, (0, 0)), (4, (0, 1)), (-4, (0, 0)), (-5, (-1, 15)),
                (64, (0, 8)), (128, (1, 0)), (255, (2, 0)), (-256, (-2, 0)), (124, (1, 0))):
    expect(f"k and p of D = {d}", data.interpolation_step(d) == want,
           f"{data.interpolation_step(d)} against {want}")
expect("sixteen interpolation rows, the first the identity",
       len(data.INTERPOLATION) == 16 and data.INTERPOLATION[0] == (0, 0, 256, 0), "")
expect("rows mirrored about half a sample",
       all(data.INTERPOLATION[p] == data.INTERPOLATION[16 - p][::-1] for p in range(1, 16)),
       "")

# ----------------------------------------------------------------------------
# Weight sets
# ----------------------------------------------------------------------------
sets = data.weight_sets(template, taps, shift, 0)
expect("W_0 at D = 0 is the scan set", sets[0] == scan, f"{sets[0]} against {scan}")
whole = data.weight_sets(template, taps, shift, 128)
moved = [(int(template[t - 1].real) >> shift, int(template[t - 1].imag) >> shift) for t in taps]
expect("one sample later takes the tap before each finger", whole[0] == moved,
       f"{whole[0]} against {moved}")
expect("W_+1 at D + 128 equals W_0 at D", whole[1] == sets[0], f"{whole[1]} against {sets[0]}")
expect("W_-1 at D equals W_0 at D + 128", sets[-1] == whole[0], f"{sets[-1]} against {whole[0]}")

# the interpolated weights follow a path that has moved, better than the scan set
for d in (16, 40, 64, 100):
    later = path_template(16.3 + d / 128)
    renewed = data.weight_sets(template, taps, shift, d)[0]
    target = [(int(later[t].real) >> shift, int(later[t].imag) >> shift) for t in taps]
    error_renewed = sum((a - c) ** 2 + (b - e) ** 2 for (a, b), (c, e) in zip(renewed, target))
    error_scan = sum((a - c) ** 2 + (b - e) ** 2 for (a, b), (c, e) in zip(scan, target))
    expect(f"renewed weights nearer the moved path at D = {d}", error_renewed < error_scan / 2,
           f"{error_renewed} against {error_scan}")

# saturation and taps outside the template
edge = [0j] * data.TEMPLATE_TAPS
edge[0] = complex(127, -128)
edge[1] = complex(-128, 127)
edge[31] = complex(127, 127)
edge[30] = complex(-100, 60)
edge_taps, edge_shift, _ = data.rake_fingers(edge)
for d in (-256, -200, 200, 255):
    for j, weights in data.weight_sets(edge, edge_taps, edge_shift, d).items():
        expect(f"weights within 8 bits, D = {d}, set {j}",
               all(-128 <= v <= 127 for w in weights for v in w), f"{weights}")
expect("taps outside 0 to 31 count as zero",
       data.interpolated_weight(edge, -1, 0, 0) == (0, 0)
       and data.interpolated_weight(edge, 33, 0, 0) == (0, 0), "")
big = [complex(30000, -30000)] * data.TEMPLATE_TAPS
expect("a weight saturates at -128 and 127",
       data.interpolated_weight(big, 16, 8, 0) == (127, -128),
       f"{data.interpolated_weight(big, 16, 8, 0)}")

# ----------------------------------------------------------------------------
# Choice of set by slip count
# ----------------------------------------------------------------------------
expect("set choice", [data.set_choice(s, 2) for s in (2, 3, 0, 1)] == [0, 1, 0, -1],
       f"{[data.set_choice(s, 2) for s in (2, 3, 0, 1)]}")

# ----------------------------------------------------------------------------
# Renewal schedule
# ----------------------------------------------------------------------------
renewal = data.WeightRenewal(template)
expect("latency of four fingers", renewal.latency == 53, f"{renewal.latency}")
renewal.step(100, False, True, 40, 0, 0, True)
expect("no renewal before the PHR state", renewal.starts == [], f"{renewal.starts}")
renewal.step(101, True, True, 40, 0, 0, False)
expect("no renewal before the template mean", renewal.starts == [], f"{renewal.starts}")
renewal.step(102, True, False, 40, 0, 0, True)
expect("no renewal on an invalid word", renewal.starts == [], f"{renewal.starts}")
renewal.step(103, True, True, 40, 1, 10, True)
expect("first renewal on the first valid word", renewal.starts == [(103, 30, 1)],
       f"{renewal.starts}")
for cycle in range(104, 156):
    renewal.step(cycle, True, True, 90, 1, 10, True)
expect("sets not in force before 53 cycles", renewal.in_force is None
       and renewal.weights(1) == renewal.scan, f"{renewal.in_force is None}")
renewal.step(156, True, True, 45, 1, 10, True)
expect("sets in force 53 cycles after the start", renewal.in_force is not None
       and renewal.in_force[1] == 1, f"{renewal.in_force}")
expect("no renewal below 1/8 sample of change", len(renewal.starts) == 1, f"{renewal.starts}")
renewal.step(157, True, True, 55, 1, 10, True)
expect("no renewal one below 1/8 sample of change", len(renewal.starts) == 1,
       f"{renewal.starts}")
renewal.step(158, True, True, 56, 1, 10, True)
expect("renewal at 1/8 sample of change", renewal.starts[-1] == (158, 46, 1),
       f"{renewal.starts}")
expected_sets = data.weight_sets(template, taps, shift, 30)
expect("symbols of the set's count take W_0, of the next count W_+1, of the one before W_-1",
       (renewal.weights(1), renewal.weights(2), renewal.weights(0))
       == (expected_sets[0], expected_sets[1], expected_sets[-1]), "")

for line in failures:
    print(f"FAIL {line}")
print(f"test_dem_weights: {len(failures)} failures")
sys.exit(1 if failures else 0)
