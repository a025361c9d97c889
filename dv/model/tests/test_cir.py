#!/usr/bin/env python3
# ============================================================================
# test_cir.py : CIR accumulation and despreading model self-test
# ============================================================================

import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from nvu_model import cir  # noqa: E402

failures = []
rng = random.Random(20)


def expect(what, condition, detail):
    if not condition:
        failures.append(f"{what}: {detail}")


def random_code(length):
    return [rng.choice((-1, 0, 1, 1)) for _ in range(length)]


def random_stream(count):
    return ([rng.randint(-512, 511) for _ in range(count)],
            [rng.randint(-512, 511) for _ in range(count)])


def correlate(folded, code, spread, symbol, shift):
    """Cyclic correlation by matrix product, rounded half up and saturated."""
    matrix = np.zeros((symbol, symbol), dtype=object)
    for k in range(symbol):
        for i, c in enumerate(code):
            matrix[k, (k + i * spread) % symbol] += c
    taps = []
    for part in folded:
        h = matrix.dot(np.asarray(part, dtype=object))
        y = [(v + (1 << shift >> 1)) // (1 << shift) for v in h]
        taps.append([min(max(v, cir.CIR_MIN), cir.CIR_MAX) for v in y])
    return taps


# ----------------------------------------------------------------------------
# Contiguous window in every mode
# ----------------------------------------------------------------------------
for prf in (0, 1):
    for code_len in (0, 1):
        spread, length, symbol, period = cir.dimensions(prf, code_len)
        code = random_code(length)
        count = 9
        first_tag = rng.randint(0, 1000)
        start = rng.randint(0, 2 * symbol)
        samples_i, samples_q = random_stream(start + (count + 2) * symbol + 16)
        acc = cir.accumulate_stream(samples_i, samples_q, first_tag, start, count, prf, code_len)
        expect(f"N={symbol} symbols accumulated", (acc.stopped, acc.accumulated) == (True, count),
               f"{acc.stopped} {acc.accumulated}")

        folded = [np.asarray(part[start:start + count * symbol]).reshape(count, symbol).sum(0)
                  for part in (samples_i, samples_q)]
        for shift in (0, 3):
            taps, _ = cir.despread(acc.result(), code, spread, symbol, shift)
            expected = correlate(folded, code, spread, symbol, shift)
            seen = [[tap[part] for tap in taps] for part in range(2)]
            expect(f"N={symbol} shift {shift} taps", seen == expected,
                   f"{sum(a != b for a, b in zip(seen[0] + seen[1], expected[0] + expected[1]))} "
                   f"differ")


# ----------------------------------------------------------------------------
# Entry map with slips
# ----------------------------------------------------------------------------
def entries_by_rule(samples, n0, slips, stop_cycle, symbol, period):
    """Entry sums from the position rule, for samples numbered from cycle 0."""
    steps = {8 * cycle + lane: -1 if direction == cir.REPEAT else 1
             for cycle, lane, direction in slips}
    entries = [0] * period
    position = -1
    positions = {}
    for n in range(n0, len(samples)):
        position = 0 if n == n0 else position + 1 + steps.get(n, 0)
        positions[n] = position
    final_symbol = positions[8 * stop_cycle - 1] // symbol
    for n, p in positions.items():
        if p // symbol <= final_symbol:
            entries[p % period] += samples[n]
    return entries


for prf, code_len, slips in ((0, 0, ((300, 3, cir.REPEAT), (700, 0, cir.SKIP))),
                             (1, 1, ((290, 0, cir.REPEAT), (600, 5, cir.SKIP))),
                             (1, 0, ((260, 7, cir.SKIP), (520, 1, cir.SKIP)))):
    spread, length, symbol, period = cir.dimensions(prf, code_len)
    n0 = rng.randint(8, 40)
    stop_cycle = 1000
    samples_i, samples_q = random_stream(8 * (stop_cycle + 200))
    acc = cir.Accumulation(prf, code_len, n0, 0)
    commands = {cycle: (lane, direction) for cycle, lane, direction in slips}
    for cycle in range(stop_cycle + 200):
        lanes = slice(8 * cycle, 8 * cycle + 8)
        acc.feed(cycle, cycle, samples_i[lanes], samples_q[lanes], commands.get(cycle), False,
                 False, cycle == stop_cycle)
    expected = [entries_by_rule(part, n0, slips, stop_cycle, symbol, period)
                for part in (samples_i, samples_q)]
    seen = [[entry[part] for entry in acc.result()] for part in range(2)]
    expect(f"N={symbol} entries with slips", seen == expected,
           f"{sum(a != b for a, b in zip(seen[0] + seen[1], expected[0] + expected[1]))} differ")
    expect(f"N={symbol} slips applied", len(acc.applied_slips) == len(slips),
           f"{len(acc.applied_slips)}")

# ----------------------------------------------------------------------------
# Received stream with slips at lane 0
# ----------------------------------------------------------------------------
for prf, code_len, directions in ((0, 1, (cir.SKIP, cir.SKIP)), (0, 0, (cir.REPEAT, cir.REPEAT))):
    spread, length, symbol, period = cir.dimensions(prf, code_len)
    start = rng.randint(0, symbol)
    count = 14000 // symbol
    slips = [(8 * (start // 8 + 400), directions[0]), (8 * (start // 8 + 1100), directions[1])]
    samples_i, samples_q = random_stream(start + (count + 3) * symbol)
    acc = cir.accumulate_stream(samples_i, samples_q, 77, start, count, prf, code_len, slips)
    steps = {index: -1 if direction == cir.REPEAT else 1 for index, direction in slips}
    expected = [[0] * period for _ in range(2)]
    position = 0
    for n in range(start, len(samples_i)):
        position = 0 if n == start else position + 1 + steps.get(n, 0)
        if position < count * symbol:
            expected[0][position % period] += samples_i[n]
            expected[1][position % period] += samples_q[n]
    seen = [[entry[part] for entry in acc.result()] for part in range(2)]
    expect(f"N={symbol} stream with slips", seen == expected and acc.accumulated == count,
           f"{acc.accumulated} symbols, "
           f"{sum(a != b for a, b in zip(seen[0] + seen[1], expected[0] + expected[1]))} differ")

for line in failures:
    print(f"FAIL {line}")
print(f"test_cir: {len(failures)} failures")
sys.exit(1 if failures else 0)
