# ============================================================================
# fp.py : first-path refinement and PDoA reference model
# ============================================================================

import functools
import json
import math
import os
import tempfile

import numpy as np

from . import pulse

WINDOW_TAPS = 32
WINDOW_PRE = 24
NOISE_TAPS_MAX = 128
TABLE_BINS = 16
TABLE_POINTS = 33
PDOA_STEPS = 14
PDOA_ANGLES = [round(65536 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(PDOA_STEPS)]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def magnitude(i, q):
    a = abs(int(i))
    b = abs(int(q))
    return max(a, b) + (min(a, b) >> 1)


def sat16(value):
    return max(-32768, min(32767, value))


# ----------------------------------------------------------------------------
# Fraction table, from the smeared pulse
# ----------------------------------------------------------------------------

def smeared(t, width):
    """Pulse averaged over a centred box of the given width, midpoint rule.

    t may be an array; the average runs along a new last axis.
    """
    points = 4096
    offsets = (np.arange(points) + 0.5) / points * width - width / 2
    t = np.asarray(t, dtype=float)
    return np.mean(pulse.pulse(t[..., None] - offsets), axis=-1)


def lobe_ratio(phi, width):
    left = smeared(-1 - phi, width)
    centre = smeared(-phi, width)
    right = smeared(1 - phi, width)
    return (right - left) / (2 * centre - left - right)


def phi_for_ratio(ratio, width, steps=60):
    """Fraction in [0, 1/2] whose ratio is the given one, by bisection."""
    ratio = np.asarray(ratio, dtype=float)
    low = np.zeros(ratio.shape)
    high = np.full(ratio.shape, 0.5)
    for _ in range(steps):
        middle = (low + high) / 2
        below = lobe_ratio(middle, width) < ratio
        low = np.where(below, middle, low)
        high = np.where(below, high, middle)
    return (low + high) / 2


def bin_width(span_bin):
    return (16 * span_bin + 8) / 128.0


@functools.lru_cache(maxsize=None)
def fraction_table():
    """TPL(B, j) in 1/1024 sample.

    The table takes about half a minute to compute, so a copy is kept in the
    temporary folder and replaced atomically.
    """
    cache = os.path.join(tempfile.gettempdir(), "nvu_fp_fraction_table_v1.json")
    try:
        with open(cache) as handle:
            table = json.load(handle)
        if len(table) == TABLE_BINS and all(len(row) == TABLE_POINTS for row in table):
            return table
    except (OSError, ValueError):
        pass
    targets = np.arange(TABLE_POINTS) / 32.0
    table = []
    for span_bin in range(TABLE_BINS):
        phi = phi_for_ratio(targets, bin_width(span_bin))
        table.append([int(math.floor(1024 * value + 0.5)) for value in phi])
    handle = tempfile.NamedTemporaryFile("w", dir=os.path.dirname(cache), delete=False)
    with handle:
        json.dump(table, handle)
    os.replace(handle.name, cache)
    return table


# ----------------------------------------------------------------------------
# Bit-exact preamble first path and PDoA
# ----------------------------------------------------------------------------

def window_start(peak_tap):
    return peak_tap - WINDOW_PRE


def noise_floor(mags, peak_tap):
    start = window_start(peak_tap)
    if start <= 0:
        return 0
    count = 1 << int(math.floor(math.log2(min(start, NOISE_TAPS_MAX))))
    return sum(mags[start - count:start]) // count


def capture(taps_i, taps_q, peak_tap):
    """Window slots of one chain: (magnitude, i, q), zero outside the CIR."""
    start = window_start(peak_tap)
    slots = []
    for s in range(WINDOW_TAPS):
        tap = start + s
        if 0 <= tap < len(taps_i):
            slots.append((magnitude(taps_i[tap], taps_q[tap]), int(taps_i[tap]), int(taps_q[tap])))
        else:
            slots.append((0, 0, 0))
    return slots


def pdoa_angle(x, y):
    """Vectoring CORDIC of the PDoA, 2^16 per turn."""
    x = signed(x, 21)
    y = signed(y, 21)
    theta = 0
    if x < 0:
        x, y, theta = -x, -y, 32768
    for i in range(PDOA_STEPS):
        if y >= 0:
            x, y, theta = x + (y >> i), y - (x >> i), theta + PDOA_ANGLES[i]
        else:
            x, y, theta = x - (y >> i), y + (x >> i), theta - PDOA_ANGLES[i]
    return theta % 65536


def scaled(slots, lobe, shift):
    """Scaled (I, Q) of slots lobe-1, lobe, lobe+1, zero outside the window."""
    values = []
    for s in (lobe - 1, lobe, lobe + 1):
        if 0 <= s < WINDOW_TAPS:
            values.append((sat16(slots[s][1] >> shift), sat16(slots[s][2] >> shift)))
        else:
            values.append((0, 0))
    return values


def first_path(cirs, chain, peak_tap, noise_factor, peak_fraction, span_bin):
    """First path, amplitude, peak, noise and PDoA of the preamble CIRs.

    cirs: ((taps_i, taps_q) of chain 0, the same of chain 1); a chain that was
    not read may be None, and then the PDoA is not formed.
    """
    taps_i, taps_q = cirs[chain]
    mags = [magnitude(i, q) for i, q in zip(taps_i, taps_q)]
    peak = max(mags) if mags else 0
    peak_index = mags.index(peak) if mags else 0
    noise = noise_floor(mags, peak_tap)
    start = window_start(peak_tap)
    windows = [capture(c[0], c[1], peak_tap) if c is not None else None for c in cirs]
    slots = windows[chain]

    threshold = max((noise_factor * noise) >> 4, (peak_fraction * peak) >> 8)
    edge = None
    for s in range(WINDOW_TAPS):
        if slots[s][0] > threshold and start + s <= peak_index:
            edge = s
            break
    result = {"peak": peak, "noise": noise, "peak_tap": peak_index, "edge": edge}
    if edge is None:
        result.update(fp_index=128 * peak_index, fp_amp=peak, pdoa=0, lobe=None, fraction=0)
        return result

    def m(s):
        return slots[s][0] if s < WINDOW_TAPS else 0

    lobe = edge + 3
    for d in range(3):
        if m(edge + d) >= m(edge + d + 1):
            lobe = edge + d
            break

    shifts = []
    for w in windows:
        shifts.append(max(0, m_bits(w[lobe][0] if w is not None and lobe < WINDOW_TAPS else 0) - 15))
    (i_minus, q_minus), (i_zero, q_zero), (i_plus, q_plus) = scaled(slots, lobe, shifts[chain])
    a = i_minus * i_zero + q_minus * q_zero
    b = i_zero * i_zero + q_zero * q_zero
    c = i_plus * i_zero + q_plus * q_zero
    num = c - a
    den = 2 * b - a - c
    if den <= 0 or abs(num) >= den:
        q = 1024
    else:
        q = (1024 * abs(num)) // den
    table = fraction_table()[span_bin]
    j, r = q // 32, q % 32
    u = table[32] if j == 32 else table[j] + ((table[j + 1] - table[j]) * r) // 32
    g = (u + 4) // 8
    fraction = min(-g if num < 0 else g, 63)
    fp_index = max(0, 128 * (start + lobe) + fraction)

    pdoa = 0
    if all(w is not None for w in windows):
        step = abs(fraction)
        angles = []
        for chain_index, w in enumerate(windows):
            values = scaled(w, lobe, shifts[chain_index])
            centre = values[1]
            other = values[2] if fraction >= 0 else values[0]
            z_i = (128 - step) * centre[0] + step * other[0]
            z_q = (128 - step) * centre[1] + step * other[1]
            angles.append(pdoa_angle(z_i >> 5, z_q >> 5))
        pdoa = signed((angles[1] - angles[0]) % 65536, 16)
    result.update(fp_index=fp_index, fp_amp=slots[lobe][0] if lobe < WINDOW_TAPS else 0,
                  pdoa=pdoa, lobe=lobe, fraction=fraction, ratio=q)
    return result


def m_bits(value):
    return int(value).bit_length()


# ----------------------------------------------------------------------------
# Float refinement on the same CIR
# ----------------------------------------------------------------------------

def refine_float(cirs, chain, lobe_tap, span):
    """Float first path (taps) and PDoA (turns) around the lobe tap.

    The same lobe ratio as the design, with exact arithmetic, an exact
    inversion of the smeared-pulse ratio for the continuous span (1/128
    sample) and the complex amplitudes interpolated at the result.
    """
    def value(taps, k):
        return complex(taps[0][k], taps[1][k]) if 0 <= k < len(taps[0]) else 0j

    minus = value(cirs[chain], lobe_tap - 1)
    zero = value(cirs[chain], lobe_tap)
    plus = value(cirs[chain], lobe_tap + 1)
    a = (minus * zero.conjugate()).real
    b = abs(zero) ** 2
    c = (plus * zero.conjugate()).real
    num = c - a
    den = 2 * b - a - c
    ratio = 1.0 if den <= 0 or abs(num) >= den else abs(num) / den
    width = max(span, 1e-3) / 128.0
    phi = float(phi_for_ratio(ratio, width, steps=40))
    position = lobe_tap + (phi if num >= 0 else -phi)

    pdoa = None
    if all(c is not None for c in cirs):
        neighbour = lobe_tap + 1 if num >= 0 else lobe_tap - 1
        amplitudes = [(1 - phi) * value(c, lobe_tap) + phi * value(c, neighbour) for c in cirs]
        pdoa = (np.angle(amplitudes[1] * amplitudes[0].conjugate()) / (2 * math.pi))
    return position, pdoa
