#!/usr/bin/env python3
# ============================================================================
# test_cfo_data_loop.py : stability of the delayed data phase loop
# ============================================================================

import sys

import numpy as np

# Data updates of the loop filter, one per 512-sample block of 64 cycles
PERIOD = 64
DATA_SHIFTS = (3, 7)
DELAYS = range(100, 401)
RADIUS_LIMIT = 0.98

# Residual left after the preamble, against a quarter turn of the BPSK decisions
QUARTER_TURN = 16384
WORDS_PER_PPM = 2 ** 22 / 19231
RESIDUAL_PPM = 2.5
TRANSIENT_UPDATES = 400

# Settings that the register allows, for the former rule sp = KP and si = KI
LEGAL = [(kp, ki) for kp in range(2, 16) for ki in range(4, 16)]


def phase_step(words, delay):
    """Phase step of an update in 2^-16 turn, from the word offsets in effect earlier.

    The update measures the mean phase of one block, so its step against the
    previous update weights the words of the 127 cycles around the cycle
    delay cycles before its load by a triangle, and one cycle at word w turns
    the phase by w / 32. words(m) is the word of the m-th load before this one.
    """
    step = 0.0
    for offset in range(-PERIOD + 1, PERIOD):
        back = -((offset - delay) // PERIOD)
        step -= (PERIOD - abs(offset)) / PERIOD * words(back) / 32
    return step


def update(error, integral, shift_p, shift_i):
    frequency = error / 2
    integral += frequency / 2 ** shift_i
    return integral, integral + frequency / 2 ** shift_p


def loop_matrix(shift_p, shift_i, delay):
    """One update as a linear map of (e, I, W_1, ..., W_depth), the word offsets newest first."""
    depth = (delay + PERIOD) // PERIOD + 2
    size = 2 + depth
    matrix = np.zeros((size, size))
    for column in range(size):
        state = np.zeros(size)
        state[column] = 1.0
        error = state[0] + phase_step(lambda back: state[1 + back], delay)
        integral, word = update(error, state[1], shift_p, shift_i)
        matrix[:, column] = np.concatenate(([error, integral, word], state[2:-1]))
    return matrix


def radius(shift_p, shift_i, delay):
    return float(max(abs(np.linalg.eigvals(loop_matrix(shift_p, shift_i, delay)))))


def peak_phase(shift_p, shift_i, delay, offset):
    """Largest data phase error after the loop starts on a word offset by offset LSB."""
    error, integral = 0.0, offset
    history = []
    peak = 0.0
    for _ in range(TRANSIENT_UPDATES):
        error += phase_step(lambda back: history[-back] if back <= len(history) else offset,
                            delay)
        integral, word = update(error, integral, shift_p, shift_i)
        history.append(word)
        peak = max(peak, abs(error))
    return peak, error


failures = []

# ----------------------------------------------------------------------------
# Fixed data shifts over the whole delay range
# ----------------------------------------------------------------------------
radii = [radius(*DATA_SHIFTS, delay) for delay in DELAYS]
worst = max(radii)
print(f"data shifts {DATA_SHIFTS}: spectral radius {min(radii):.4f} to {worst:.4f} "
      f"over delays {DELAYS[0]} to {DELAYS[-1]} cycles")
if worst >= RADIUS_LIMIT:
    failures.append(f"spectral radius {worst:.4f} at sp, si = {DATA_SHIFTS}")

offset = RESIDUAL_PPM * WORDS_PER_PPM
for delay in (DELAYS[0], 250, DELAYS[-1]):
    for sign in (1, -1):
        peak, final = peak_phase(*DATA_SHIFTS, delay, sign * offset)
        print(f"{sign * RESIDUAL_PPM:+} ppm at {delay} cycles: peak phase {peak:.0f}, "
              f"after {TRANSIENT_UPDATES} updates {final:.1f}")
        if peak >= QUARTER_TURN or abs(final) > 1.0:
            failures.append(f"{sign * RESIDUAL_PPM:+} ppm at {delay} cycles: peak {peak:.0f}, "
                            f"final {final:.1f}")

# ----------------------------------------------------------------------------
# The former rule, sp = KP and si = KI, fails at legal settings
# ----------------------------------------------------------------------------
unstable = []
for kp, ki in LEGAL:
    peak_radius = max(radius(kp, ki, delay) for delay in DELAYS[::10])
    if peak_radius >= 1.0:
        unstable.append((kp, ki, peak_radius))
print(f"{len(unstable)} of {len(LEGAL)} legal (KP, KI) unstable as data shifts: "
      + ", ".join(f"({kp}, {ki}) {value:.3f}" for kp, ki, value in unstable[:8]) + ", ...")
if not any((kp, ki) == (2, 4) for kp, ki, _ in unstable):
    failures.append("KP 2 and KI 4 stable as data shifts, so the model sees nothing")

for failure in failures:
    print(f"FAIL {failure}")
print("PASS" if not failures else "FAILED")
sys.exit(1 if failures else 0)
