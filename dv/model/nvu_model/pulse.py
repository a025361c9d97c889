# ============================================================================
# pulse.py : raised-cosine pulse seen at the ADC
# ============================================================================

import numpy as np

ROLLOFF = 0.5
SPAN = 8


def pulse(t):
    """p(t) with t in sample periods, unit peak, zero for |t| >= SPAN."""
    t = np.asarray(t, dtype=float)
    denominator = 1.0 - (2.0 * ROLLOFF * t) ** 2
    singular = np.abs(denominator) < 1e-9

    # Use the limit (pi/4) sinc(1/(2 beta)) at t = +-1/(2 beta).
    safe = np.where(singular, 1.0, denominator)
    value = np.sinc(t) * np.cos(np.pi * ROLLOFF * t) / safe
    value = np.where(singular, np.pi / 4 * np.sinc(1 / (2 * ROLLOFF)), value)
    return np.where(np.abs(t) < SPAN, value, 0.0)


def render(stream, delay, length=None):
    """Received samples of a pulse stream over one path of the given delay.

    Sample n is sum over m of stream[m] p(n - m - delay), delay in samples.
    """
    stream = np.asarray(stream, dtype=float)
    first = int(np.floor(delay)) - SPAN + 1
    offsets = np.arange(first, first + 2 * SPAN + 1)
    kernel = pulse(offsets - delay)
    full = np.convolve(stream, kernel)

    if length is None:
        length = len(stream) + max(first + len(kernel) - 1, 0)
    out = np.zeros(length)
    index = np.arange(len(full)) + first
    keep = (index >= 0) & (index < length)
    out[index[keep]] = full[keep]
    return out
