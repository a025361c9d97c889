#!/usr/bin/env python3
# ============================================================================
# sfd_inverted.py : soft SFD commit on an inverted template
# ============================================================================

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import sfd  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tests", "cases")
HARD_ERRS0 = 0x00000040
HARD_ERRS2 = 0x00020040

failures = []


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def load_case(name):
    """Header fields and the windows (frame symbol, template flag, taps) of a case."""
    header = {}
    windows = []
    with open(os.path.join(CASES, name)) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if words[0] == "window":
                values = [int(v) for v in words[3:]]
                taps = [complex(values[2 * t], values[2 * t + 1]) for t in range(32)]
                windows.append((int(words[1]), int(words[2]), taps))
            else:
                header[words[0]] = dict(zip(words[1::2], words[2::2]))
    return header, windows


def run(header, windows, config):
    """Tracker over the template windows; returns it and the SFD start in its numbering."""
    table = int(header["sfd"]["table"], 16)
    length = int(header["sfd"]["length"])
    symbol = int(header["mode"]["symbol"])
    previous = [taps for _, template, taps in windows if not template][-1]
    symbols = [(frame_symbol, taps) for frame_symbol, template, taps in windows if template]
    tracker = sfd.Tracker(table, length, config, previous, symbol=symbol)
    for _, taps in symbols:
        if tracker.step(taps) is not None:
            break
    start = next(u for u, (frame_symbol, _) in enumerate(symbols)
                 if frame_symbol == int(header["sfd"]["first"]))
    return tracker, start


def check_timing(label, tracker, start):
    """A frame is confirmed only with the SFD's own timing, because the RMARKER follows from
    the commit (section 7.3). A commit off the SFD, which the soft rule can make on inverted
    projections (section 7.1), must end in a cancel."""
    expect(f"{label}: detection check passed", tracker.check is not None
           and tracker.check[0] == "pass", f"check {tracker.check}, events {tracker.events}")
    if tracker.committed is None:
        return
    offset = tracker.committed - start
    where = f"{abs(offset)} symbols {'before' if offset < 0 else 'after'} the SFD"
    verdict = tracker.outcome[0] if tracker.outcome is not None else None
    if offset:
        expect(f"{label}: commit off the SFD cancelled", verdict == "cancel",
               f"committed SFD symbol 0 at template symbol {tracker.committed}, {where}, "
               f"verdict {verdict}, events {tracker.events}")
    if verdict == "confirm":
        expect(f"{label}: confirmed frame timed on the SFD", offset == 0,
               f"confirmed with SFD symbol 0 {where}, so the RMARKER is "
               f"{abs(offset)} symbols {'early' if offset < 0 else 'late'}")


# ----------------------------------------------------------------------------
# Frames of the model chain
# ----------------------------------------------------------------------------
# The N = 62 frame has settled half a turn off before the SFD, and in the
# N = 124 frame the projections turn half a turn over the SFD.
for name, symbol in (("sfd_inverted_n62.txt", 62), ("sfd_inverted_n124.txt", 124)):
    header, windows = load_case(name)
    config = int(header["sfd"]["config"], 16)
    tracker, start = run(header, windows, config)
    elements = tracker.elements

    # the case holds what it claims
    expect(f"{name}: coarse estimate below the magnitude gate",
           int(header["coarse"]["magnitude"]) < 128 and int(header["coarse"]["word"]) == 0,
           f"{header['coarse']}")
    if symbol == 62:
        against = tracker.values[start - 3:start]
        expect(f"{name}: last three preamble symbols project negative onto the template",
               len(against) == 3 and all(v < 0 for v in against), f"soft values {against}")
    else:
        against = [v * s for v, s in zip(tracker.values[start + 5:start + 8], elements[5:])]
        expect(f"{name}: SFD symbols 5 to 7 project against their elements",
               len(against) == 3 and all(v < 0 for v in against), f"signed values {against}")
    check_timing(f"soft rule SFD_CFG 0x{config:08x}, N = {symbol}", tracker, start)

    # the mismatch rule on the same windows, for comparison
    for hard in (HARD_ERRS0, HARD_ERRS2):
        tracker, start = run(header, windows, hard)
        check_timing(f"mismatch rule SFD_CFG 0x{hard:08x}, N = {symbol}", tracker, start)

# ----------------------------------------------------------------------------
# Noise-free inverted stream
# ----------------------------------------------------------------------------
# Preamble and SFD windows all negated against the template, which the loop
# leaves when it settles half a turn off. Without noise the last symbol of the
# early window is exactly 0, so the early commit is cancelled, not confirmed.
shape = [round(4096 * v) for v in sfd.window_shape(0.3)]
elements = sfd.table_elements(sfd.EXAMPLE_SFD8, 8)
polarities = [1] * 12 + [-1] * 28 + [-e for e in elements] + [0, 0, 0]
tracker = sfd.Tracker(sfd.EXAMPLE_SFD8, 8, sfd.TARGET_SFD_CFG, [complex(v, 0) for v in shape],
                      symbol=62)
for polarity in polarities:
    if tracker.step([complex(polarity * v, 0) for v in shape]) is not None:
        break
check_timing("soft rule, noise-free inverted stream", tracker, 40)
expect("noise-free inverted stream: early commit reached", tracker.committed == 37,
       f"events {tracker.events}")

for line in failures:
    print(f"FAIL {line}")
print(f"sfd_inverted: {len(failures)} failures")
sys.exit(1 if failures else 0)
