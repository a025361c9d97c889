# ============================================================================
# fp.py : first-path refinement and PDoA reference model
# ============================================================================

import functools
import json
import math
import os
import tempfile

import numpy as np

from . import channel, pulse

WINDOW_TAPS = 32
WINDOW_PRE = 24
NOISE_TAPS_MAX = 128
TABLE_SPANS = 17
SPAN_STEP = 16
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

def smeared(t, width, points=4096):
    """Pulse averaged over a centred box of the given width, midpoint rule.

    t may be an array; the average runs along a new last axis.
    """
    offsets = (np.arange(points) + 0.5) / points * width - width / 2
    t = np.asarray(t, dtype=float)
    return np.mean(pulse.pulse(t[..., None] - offsets), axis=-1)


def lobe_ratio(phi, width, points=4096):
    left = smeared(-1 - phi, width, points)
    centre = smeared(-phi, width, points)
    right = smeared(1 - phi, width, points)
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


@functools.lru_cache(maxsize=None)
def ratio_grid(span, points=257):
    """(ratios, fractions) of the smeared pulse of a span in 1/128 sample on a grid over [0, 1/2].

    Linear interpolation on this grid inverts the ratio to within 1e-5
    sample, far quicker than bisection when many frames share a span. The
    box takes 256 points here, which moves the ratio by less than 1e-6.
    """
    phi = np.linspace(0.0, 0.5, points)
    return lobe_ratio(phi, span / 128.0, 256), phi


def point_width(point):
    return SPAN_STEP * point / 128.0


@functools.lru_cache(maxsize=None)
def fraction_table():
    """TPL(B, j) in 1/1024 sample, span points B = 0 to 16.

    The table takes about half a minute to compute, so a copy is kept in the
    temporary folder and replaced atomically.
    """
    cache = os.path.join(tempfile.gettempdir(), "nvu_fp_fraction_table_v2.json")
    try:
        with open(cache) as handle:
            table = json.load(handle)
        if len(table) == TABLE_SPANS and all(len(row) == TABLE_POINTS for row in table):
            return table
    except (OSError, ValueError):
        pass
    targets = np.arange(TABLE_POINTS) / 32.0
    table = []
    for point in range(TABLE_SPANS):
        phi = phi_for_ratio(targets, point_width(point))
        table.append([int(math.floor(1024 * value + 0.5)) for value in phi])
    handle = tempfile.NamedTemporaryFile("w", dir=os.path.dirname(cache), delete=False)
    with handle:
        json.dump(table, handle)
    os.replace(handle.name, cache)
    return table


# ----------------------------------------------------------------------------
# Bit-exact preamble first path, PDoA and referral
# ----------------------------------------------------------------------------

SCALE_DEFAULT = 19231
INDEX_MAX = (1 << 19) - 1
INDEX_UNIT = 1024


def window_start(peak_tap):
    return peak_tap - WINDOW_PRE


def noise_taps(peak_tap):
    """(first noise tap, count C) ahead of the window; count 0 without noise taps."""
    start = window_start(peak_tap)
    if start <= 0:
        return start, 0
    count = 1 << int(math.floor(math.log2(min(start, NOISE_TAPS_MAX))))
    return start - count, count


def noise_sum(mags, peak_tap):
    first, count = noise_taps(peak_tap)
    return sum(mags[first:first + count])


def capture(taps_i, taps_q, first):
    """Window slots of one chain from tap first on: (magnitude, i, q), zero outside the CIR."""
    slots = []
    for s in range(WINDOW_TAPS):
        tap = first + s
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


def projections(values):
    """(a, b, c) of one chain's scaled slots, projected onto its lobe slot."""
    (i_minus, q_minus), (i_zero, q_zero), (i_plus, q_plus) = values
    return (i_minus * i_zero + q_minus * q_zero,
            i_zero * i_zero + q_zero * q_zero,
            i_plus * i_zero + q_plus * q_zero)


def table_fraction(num, den, span):
    """Ratio q and the unsigned fraction u in 1/1024 sample, interpolated in ratio and span.

    span is the 8-bit residual span in 1/128 sample. Both interpolations are
    exact integer sums, rounded once.
    """
    if den <= 0 or abs(num) >= den:
        q = 1024
    else:
        q = (1024 * abs(num)) // den
    table = fraction_table()
    point, span_rest = span // SPAN_STEP, span % SPAN_STEP
    j, r = q // 32, q % 32

    def along(row):
        upper = row[j + 1] if j < 32 else row[32]
        return (32 - r) * row[j] + r * upper

    low = along(table[point])
    high = along(table[point + 1])
    u = ((SPAN_STEP - span_rest) * low + span_rest * high + 256) // 512
    return q, u


def carrier_factor(scale):
    """G in 2^-32 of 1 / (C x 2^16) from CFO_CFG.SCALE, 0 selecting the default."""
    scale = scale or SCALE_DEFAULT
    return (4096 * scale + 7812) // 15625


def carrier_ratio(scale):
    """C, the carrier in sample rates, that CFO_CFG.SCALE programs."""
    return 250000.0 / (scale or SCALE_DEFAULT)


def chain_pdoa(chains, fraction):
    """PDOA of the two chains' scaled slots, interpolated at the fraction in 1/128 sample."""
    step = abs(fraction)
    angles = []
    for values in chains:
        centre = values[1]
        other = values[2] if fraction >= 0 else values[0]
        z_i = (128 - step) * centre[0] + step * other[0]
        z_q = (128 - step) * centre[1] + step * other[1]
        angles.append(pdoa_angle(z_i >> 5, z_q >> 5))
    return signed((angles[1] - angles[0]) % 65536, 16)


def referral(b_zero, b_one, pdoa, factor):
    """Weight w of chain 1 and the referral R to antenna 0 in 1/1024 sample."""
    weight = 1024 if b_zero == 0 else (1024 * b_one) // (b_zero + b_one)
    return weight, (weight * pdoa * factor + (1 << 31)) >> 32


def lobe_slot(levels, edge):
    def level(s):
        return levels[s] if s < WINDOW_TAPS else 0

    for d in range(3):
        if level(edge + d) >= level(edge + d + 1):
            return edge + d
    return edge + 3


def refine(windows, lobe, span, factor):
    """Signed fraction, PDoA, weight and referral of two chains' windows at a lobe slot."""
    shift = max(0, max(w[lobe][0] for w in windows).bit_length() - 15)
    chains = [scaled(w, lobe, shift) for w in windows]
    sums = [projections(values) for values in chains]
    num = sum(c - a for a, b, c in sums)
    den = sum(2 * b - a - c for a, b, c in sums)
    q, u = table_fraction(num, den, span)
    signed_u = -u if num < 0 else u
    g = (u + 4) // 8
    fraction = -g if num < 0 else g
    pdoa = chain_pdoa(chains, fraction)
    weight, shift_back = referral(sums[0][1], sums[1][1], pdoa, factor)
    return {"ratio": q, "combined_fraction": signed_u, "fraction": fraction, "pdoa": pdoa,
            "weight": weight, "referral": shift_back}


def limit_index(value):
    return max(0, min(INDEX_MAX, value))


def first_path(cirs, chain, peak_tap, noise_factor, peak_fraction, span, scale=0):
    """First path at antenna 0, amplitude, peak, noise and PDoA of the preamble CIRs.

    cirs: ((taps_i, taps_q) of chain 0, the same of chain 1). Edge, lobe and
    peak slot come from the combined magnitude, and chain selects only the
    reported amplitude, peak and noise. span is cfo_res_span and scale the
    CFO_CFG.SCALE field. fp_index is the port value, tap x 1024 + fraction.
    """
    mags = [[magnitude(i, q) for i, q in zip(taps_i, taps_q)] for taps_i, taps_q in cirs]
    peaks = [max(m) if m else 0 for m in mags]
    peak_taps = [m.index(peak) if m else 0 for m, peak in zip(mags, peaks)]
    sums = [noise_sum(m, peak_tap) for m in mags]
    _, count = noise_taps(peak_tap)
    noises = [total // count if count else 0 for total in sums]
    start = window_start(peak_tap)
    windows = [capture(taps_i, taps_q, start) for taps_i, taps_q in cirs]

    # combined magnitude, peak slot and thresholds
    combined = [windows[0][s][0] + windows[1][s][0] for s in range(WINDOW_TAPS)]
    combined_peak = max(combined)
    peak_slot = combined.index(combined_peak)
    combined_noise = (sums[0] + sums[1]) // count if count else 0
    threshold = max((noise_factor * combined_noise) >> 4, (peak_fraction * combined_peak) >> 8)
    edge = next((s for s in range(peak_slot + 1) if combined[s] > threshold), None)
    result = {"peak": peaks[chain], "noise": noises[chain], "peak_tap": peak_taps[chain],
              "peak_slot": peak_slot, "edge": edge}
    if edge is None:
        result.update(fp_index=limit_index(INDEX_UNIT * (start + peak_slot)),
                      fp_amp=peaks[chain], pdoa=0, lobe=None, fraction=0, referral=0)
        return result

    lobe = lobe_slot(combined, edge)
    result.update(refine(windows, lobe, span, carrier_factor(scale)))
    result.update(fp_index=limit_index(INDEX_UNIT * (start + lobe) + result["combined_fraction"]
                                       + result["referral"]),
                  fp_amp=windows[chain][lobe][0], lobe=lobe)
    return result


# ----------------------------------------------------------------------------
# Float refinement on the same CIRs
# ----------------------------------------------------------------------------

def float_terms(cirs, lobe_tap, chains=(0, 1)):
    """Exact num, den and energy of each chain at a lobe tap, summed over the chains."""
    num = 0.0
    den = 0.0
    energy = [0.0, 0.0]
    for chain in chains:
        minus, zero, plus = (tap_value(cirs[chain], lobe_tap + k) for k in (-1, 0, 1))
        a = (minus * zero.conjugate()).real
        b = abs(zero) ** 2
        c = (plus * zero.conjugate()).real
        num += c - a
        den += 2 * b - a - c
        energy[chain] = b
    return num, den, energy


def float_ratio(num, den):
    return 1.0 if den <= 0 or abs(num) >= den else abs(num) / den


def tap_value(taps, k):
    return complex(taps[0][k], taps[1][k]) if 0 <= k < len(taps[0]) else 0j


def float_position(cirs, lobe_tap, terms, phi, refer=True, carrier=channel.CARRIER_RATIO):
    """Position (taps) and PDoA (turns) from the terms and the inverted fraction phi.

    With refer and both chains' energies, the position is referred to
    antenna 0 through the PDoA and the weight of chain 1 on a carrier of the
    given sample rates.
    """
    num, _, energy = terms
    position = lobe_tap + (phi if num >= 0 else -phi)
    neighbour = lobe_tap + 1 if num >= 0 else lobe_tap - 1
    amplitudes = [(1 - phi) * tap_value(c, lobe_tap) + phi * tap_value(c, neighbour) for c in cirs]
    pdoa = float(np.angle(amplitudes[1] * amplitudes[0].conjugate()) / (2 * math.pi))
    if refer:
        total = energy[0] + energy[1]
        weight = energy[1] / total if total > 0 else 1.0
        position += weight * pdoa / carrier
    return position, pdoa


def refine_float(cirs, lobe_tap, span, chains=(0, 1), refer=True,
                 carrier=channel.CARRIER_RATIO):
    """Float first path (taps) and PDoA (turns) around a lobe tap.

    The ratio of the design with exact arithmetic over the given chains, an
    exact inversion of the smeared-pulse ratio for the continuous span (1/128
    sample) and the complex amplitudes interpolated at the result. One chain
    alone is never referred.
    """
    terms = float_terms(cirs, lobe_tap, chains)
    width = max(span, 1e-3) / 128.0
    phi = float(phi_for_ratio(float_ratio(terms[0], terms[1]), width, steps=40))
    return float_position(cirs, lobe_tap, terms, phi, refer and len(chains) == 2,
                          carrier)


# ----------------------------------------------------------------------------
# Bit-exact STS first path and trust
# ----------------------------------------------------------------------------

STS_TAPS = 64
STS_NOISE_TAPS = 8
STS_WINDOW_FIRST = 8
STS_CLASS = 8


def sts_first_path(cirs, peak_tap, offset, noise_factor, peak_fraction, span, scale=0):
    """STS first path of both chains from their 64 STS taps, referred to antenna 0.

    cirs holds (taps_i, taps_q) of each chain, offset is the signed
    STS_CFG.OFFSET and span is cfo_span_sts. fp_sts_index is in preamble
    tap numbering, tap x 1024 + fraction.
    """
    mags = [[magnitude(i, q) for i, q in zip(taps_i, taps_q)] for taps_i, taps_q in cirs]
    combined = [m0 + m1 for m0, m1 in zip(*mags)]
    peak = max(combined)
    peak_at = combined.index(peak)
    noise = sum(combined[:STS_NOISE_TAPS]) // STS_NOISE_TAPS
    base = peak_tap + offset + STS_WINDOW_FIRST
    windows = [capture(taps_i, taps_q, STS_WINDOW_FIRST) for taps_i, taps_q in cirs]
    levels = [windows[0][s][0] + windows[1][s][0] for s in range(WINDOW_TAPS)]
    threshold = max((noise_factor * noise) >> 4, (peak_fraction * peak) >> 8)
    limit = peak_at - STS_WINDOW_FIRST
    edge = next((s for s in range(WINDOW_TAPS) if s <= limit and levels[s] > threshold), None)
    result = {"peak": peak, "peak_at": peak_at, "noise": noise, "edge": edge, "mags": combined}
    if edge is None:
        result.update(fp_sts_index=limit_index(INDEX_UNIT * (peak_tap + offset + peak_at)),
                      lobe=None, fraction=0, referral=0)
        return result
    lobe = lobe_slot(levels, edge)
    result.update(refine(windows, lobe, span, carrier_factor(scale)))
    result.update(fp_sts_index=limit_index(INDEX_UNIT * (base + lobe) + result["combined_fraction"]
                                           + result["referral"]), lobe=lobe)
    return result


SIDE_TAPS_KEPT = 5
STS_FLOOR = 5


def sidelobe_sum(mags, peak_at):
    """S_side: sum of M over the five smallest of the seven sidelobe taps.

    The sidelobe taps lie a nonzero multiple of eight taps from the peak, and
    the two largest are left out because they may hold genuine echoes.
    """
    side = sorted(mags[t] for t in range(peak_at % STS_CLASS, STS_TAPS, STS_CLASS) if t != peak_at)
    return sum(side[:SIDE_TAPS_KEPT])


def sts_trusted(sts, pnr):
    """(fp_sts_trust, S_side): an edge, a peak clear of the noise floor and of the sidelobes."""
    side = sidelobe_sum(sts["mags"], sts["peak_at"])
    peak = sts["peak"]
    noise = sts["noise"]
    trusted = (sts["edge"] is not None and peak >= STS_FLOOR * noise
               and 8 * SIDE_TAPS_KEPT * peak + SIDE_TAPS_KEPT * pnr * noise >= pnr * side)
    return trusted, side
