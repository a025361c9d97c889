# ============================================================================
# channel.py : multipath channel with crystal offset and noise
# ============================================================================

import math

import numpy as np

from . import pulse

MASK64 = (1 << 64) - 1
GOLDEN = 0x9E3779B97F4A7C15
MIX1 = 0xBF58476D1CE4E5B9
MIX2 = 0x94D049BB133111EB

# Channel 5 carrier, 13 x 499.2 MHz
CARRIER_RATIO = 13.0


# ----------------------------------------------------------------------------
# Seeded Gaussian source
# ----------------------------------------------------------------------------

def splitmix(seed, first, count):
    """Outputs first .. first+count-1 of splitmix64 started at seed."""
    index = np.arange(first + 1, first + count + 1, dtype=np.uint64)
    with np.errstate(over="ignore"):
        z = np.uint64(seed & MASK64) + index * np.uint64(GOLDEN)
        z = (z ^ (z >> np.uint64(30))) * np.uint64(MIX1)
        z = (z ^ (z >> np.uint64(27))) * np.uint64(MIX2)
    return z ^ (z >> np.uint64(31))


def uniform(words):
    return ((words >> np.uint64(11)).astype(np.float64) + 0.5) * 2.0 ** -53


def gaussian_pairs(seed, first_pair, count):
    """Box-Muller pairs; pair k uses generator outputs 2k and 2k+1."""
    words = splitmix(seed, 2 * first_pair, 2 * count)
    u1 = uniform(words[0::2])
    u2 = uniform(words[1::2])
    radius = np.sqrt(-2.0 * np.log(u1))
    return radius * np.cos(2 * math.pi * u2), radius * np.sin(2 * math.pi * u2)


# ----------------------------------------------------------------------------
# Channel
# ----------------------------------------------------------------------------

def default_channel():
    return {
        "paths": [(0.0, 1.0 + 0.0j)],
        "antenna_phase": [0.0, 0.0],
        "antenna_delay": [0.0, 0.0],
        "ppm": 0.0,
        "carrier_ratio": CARRIER_RATIO,
        "latency": 128,
        "reference": 0,
        "sigma": 0.0,
        "sigma_step": None,
        "seed": 1,
    }


def set_arrival(channel, phase0, theta, antennas=2):
    """Antenna phases and delays of a plane wave from theta off broadside.

    With half-wavelength spacing, antenna a sees the path a sin(theta) / (2 K)
    samples later than antenna 0, K being the carrier ratio, and the phase
    that this delay gives at the carrier.
    """
    delays = [a * math.sin(theta) / (2 * channel["carrier_ratio"]) for a in range(antennas)]
    channel["antenna_delay"] = delays
    channel["antenna_phase"] = [phase0 - 2 * math.pi * channel["carrier_ratio"] * delay
                                for delay in delays]
    return channel


def arrival(channel, m, path=0):
    """Output sample time at which input sample m arrives over a path."""
    rate = 1.0 / (1.0 + channel["ppm"] * 1e-6)
    return (channel["latency"] + channel["reference"]
            + (m - channel["reference"]) * rate + channel["paths"][path][0])


def sigma_at(channel, n):
    sigma = np.full(len(n), float(channel["sigma"]))
    if channel["sigma_step"] is not None:
        start, level = channel["sigma_step"]
        sigma[n >= start] = level
    return sigma


def render(channel, stream, count, antennas=2, noise=True):
    """Complex output samples 0..count-1 per antenna for an input stream.

    Input sample m is the ternary value on the channel input at sample m.
    Output sample n of antenna a is
      exp(j (phi_a + 2 pi e K (n - D - m0))) sum_p g_p sum_m x[m]
          p(n - D - m0 - (m - m0) / (1 + e) - tau_p - d_a) + sigma (w_I + j w_Q)
    with e the offset, K the carrier ratio, D the latency, m0 the reference
    sample where the drift starts and d_a the delay of antenna a.
    """
    stream = np.asarray(stream, dtype=float)
    e = channel["ppm"] * 1e-6
    rate = 1.0 / (1.0 + e)
    origin = channel["latency"] + channel["reference"]
    n = np.arange(count)
    span = pulse.SPAN
    delays = channel.get("antenna_delay", [0.0] * antennas)

    def clean(extra):
        signal = np.zeros(count, dtype=complex)
        for m in np.flatnonzero(stream):
            for delay, gain in channel["paths"]:
                centre = origin + (m - channel["reference"]) * rate + delay + extra
                first = max(int(math.floor(centre - span)) + 1, 0)
                last = min(int(math.ceil(centre + span)) - 1, count - 1)
                if last < first:
                    continue
                window = np.arange(first, last + 1)
                signal[window] += gain * stream[m] * pulse.pulse(window - centre)
        return signal

    rotation = 2 * math.pi * e * channel["carrier_ratio"] * (n - origin)
    out = np.zeros((antennas, count), dtype=complex)
    signals = {}
    for a in range(antennas):
        extra = delays[a] if a < len(delays) else 0.0
        if extra not in signals:
            signals[extra] = clean(extra)
        out[a] = signals[extra] * np.exp(1j * (channel["antenna_phase"][a] + rotation))

    if noise:
        sigma = sigma_at(channel, n)
        for a in range(antennas):
            noise_i, noise_q = noise_samples(channel["seed"], a, count)
            out[a] += sigma * (noise_i + 1j * noise_q)
    return out


def noise_samples(seed, antenna, count):
    """Noise of one antenna; pairs run cycle by cycle, antenna, then lane."""
    cycles = (count + 7) // 8
    pair = (np.arange(cycles)[:, None] * 16 + antenna * 8
            + np.arange(8)[None, :]).reshape(-1)
    noise_i, noise_q = gaussian_pairs(seed, 0, cycles * 16)
    return noise_i[pair][:count], noise_q[pair][:count]


# ----------------------------------------------------------------------------
# ADC
# ----------------------------------------------------------------------------

def adc(samples, gain_db, full_scale=127, low=-128):
    """Gain, rounding half up and clipping to the 8-bit range."""
    scale = 10.0 ** (np.asarray(gain_db) / 20.0)
    i = np.floor(samples.real * scale + 0.5)
    q = np.floor(samples.imag * scale + 0.5)
    return (np.clip(i, low, full_scale).astype(int),
            np.clip(q, low, full_scale).astype(int))
