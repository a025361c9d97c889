# ============================================================================
# data.py : PHR and payload receiver in floating point
# ============================================================================

import math

import numpy as np

from . import air, coding, pulse

# ----------------------------------------------------------------------------
# Symbol demodulation
# ----------------------------------------------------------------------------

def burst_metric(samples, start, signs, taps):
    """Rake sum of one burst hypothesis, real part after the channel phase."""
    chips = len(signs)
    window = samples[start:start + chips + len(taps) - 1]
    if len(window) < chips + len(taps) - 1:
        window = np.concatenate([window, np.zeros(chips + len(taps) - 1 - len(window))])
    despread = np.convolve(window, np.conj(taps[::-1]), mode="valid")[:chips]
    return float(np.real(np.dot(despread, signs)))


def demodulate_symbols(samples, start, rates, config, taps, first_chip=0):
    """Soft (position, polarity) values per symbol, positive for a coded 0.

    samples is complex, start the sample of the first symbol, taps the complex
    channel estimate from the first pulse sample on."""
    prf = config["prf"]
    chips_total = first_chip + sum(air.BURST_CHIPS[(prf, r)] for r in rates)
    z = coding.scrambler(coding.scrambler_seed(config["code"]), chips_total)
    soft_position = np.zeros(len(rates))
    soft_polarity = np.zeros(len(rates))
    index = first_chip
    for k, rate in enumerate(rates):
        length = air.SYMBOL_SAMPLES[rate]
        chips = air.BURST_CHIPS[(prf, rate)]
        hop = int(z[index]) if air.HOP_POSITIONS[prf] == 2 else 0
        signs = 1.0 - 2.0 * z[index:index + chips]
        early = burst_metric(samples, start + hop * chips, signs, taps)
        late = burst_metric(samples, start + length // 2 + hop * chips, signs, taps)
        soft_position[k] = abs(early) - abs(late)
        soft_polarity[k] = early if abs(early) >= abs(late) else late
        start += length
        index += chips
    return soft_position, soft_polarity, index


# ----------------------------------------------------------------------------
# PHR and payload
# ----------------------------------------------------------------------------

def parse_phr(bits):
    header = bits[:16]
    return {
        "len": coding.bits_to_int(header[:10]),
        "rate": air.RATE_HIGH if header[10] else air.RATE_LOW,
        "crc_ok": coding.crc16(bits) == 0,
    }


def decode_payload_bits(bits, length):
    """RS and CRC over the Viterbi output of one payload."""
    data_symbols = math.ceil(8 * (length + 2) / 6)
    coded = coding.bits_to_symbols(bits)
    symbols, counts, failed = coding.rs_decode(coded, data_symbols)
    message = coding.symbols_to_bits(symbols)[:8 * (length + 2)]
    return {
        "octets": coding.bits_to_octets(message[:8 * length]),
        "rs_counts": counts,
        "rs_failed": failed,
        "crc_ok": coding.crc16(message) == 0,
    }


def receive(samples, phr_start, config, taps):
    """Decodes PHR and payload from complex samples. phr_start is the sample
    of the first PHR symbol."""
    phr_rates = [air.RATE_LOW] * air.PHR_SYMBOLS
    position, polarity, chip = demodulate_symbols(samples, phr_start, phr_rates, config, taps)
    phr = parse_phr(coding.viterbi_decode(position, polarity))
    result = {"phr": phr, "payload": None}
    if not phr["crc_ok"]:
        return result

    rate = phr["rate"]
    count = air.payload_symbols(phr["len"])
    start = phr_start + air.PHR_SYMBOLS * air.SYMBOL_SAMPLES[air.RATE_LOW]
    position, polarity, _ = demodulate_symbols(samples, start, [rate] * count, config, taps,
                                               first_chip=chip)
    bits = coding.viterbi_decode(position, polarity)
    result["payload"] = decode_payload_bits(bits, phr["len"])
    return result


# ----------------------------------------------------------------------------
# Reference link at a given SNR
# ----------------------------------------------------------------------------

def snr_db(amplitude, sigma):
    """Peak sample power of one pulse over the complex noise power."""
    return 10 * math.log10(amplitude ** 2 / (2 * sigma ** 2))


def reference_link(config, amplitude, sigma, delay, rng):
    """One frame over a single path with known channel; returns the decode.

    The receiver knows the delay and phase, so this is the reference that the
    hardware must match at the same SNR."""
    stream, _ = air.frame(config)
    places = air.layout(config)
    data = stream[places["phr"]:]
    phase = np.exp(2j * math.pi * rng.random())
    clean = amplitude * phase * pulse.render(data, delay, len(data) + 32)
    noise = sigma * (rng.standard_normal(len(clean)) + 1j * rng.standard_normal(len(clean)))
    first = int(math.floor(delay)) - pulse.SPAN + 1
    offsets = np.arange(max(first, 0), first + 2 * pulse.SPAN + 1)
    taps = amplitude * phase * pulse.pulse(offsets - delay)
    return receive(clean + noise, int(offsets[0]), config, taps)


# ----------------------------------------------------------------------------
# Rake fingers and weights that follow the path, bit-exact
# ----------------------------------------------------------------------------

FINGERS = 4
TEMPLATE_TAPS = 32
TEMPLATE_CENTRE = 16
RENEW_STEP = 16
DISPLACEMENT_MIN = -256
DISPLACEMENT_MAX = 255
SLIP_COUNT_MOD = 4
ONE_SAMPLE = 128

# Four-tap interpolation of the template moved by p/16 sample, in 1/256
INTERPOLATION = (
    (0, 0, 256, 0),
    (-6, 16, 254, -13),
    (-12, 33, 248, -23),
    (-18, 53, 240, -32),
    (-24, 73, 228, -38),
    (-30, 94, 214, -42),
    (-35, 116, 197, -44),
    (-39, 137, 179, -44),
    (-42, 158, 158, -42),
    (-44, 179, 137, -39),
    (-44, 197, 116, -35),
    (-42, 214, 94, -30),
    (-38, 228, 73, -24),
    (-32, 240, 53, -18),
    (-23, 248, 33, -12),
    (-13, 254, 16, -6),
)


def rake_fingers(template, fingers=FINGERS):
    """Finger taps t_f, the shift s and the scan set of 8-bit weights.

    template maps tap index to a complex integer. Taps rank by abs(I) + abs(Q), and a
    tap replaces an entry only when strictly larger, so the lower tap wins a tie.
    """
    taps = [template.get(t, 0j) if isinstance(template, dict) else template[t]
            for t in range(TEMPLATE_TAPS)]
    order = sorted(range(TEMPLATE_TAPS),
                   key=lambda t: -(abs(int(taps[t].real)) + abs(int(taps[t].imag))))
    kept = order[:fingers]
    largest = max(max(abs(int(taps[t].real)), abs(int(taps[t].imag))) for t in kept)
    shift = 0
    while largest >= 1 << (7 + shift):
        shift += 1
    weights = [(int(taps[t].real) >> shift, int(taps[t].imag) >> shift) for t in kept]
    return kept, shift, weights


def displacement(res_live, res_tpl):
    """D in 1/128 sample, limited to -256 to 255."""
    return min(max(res_live - res_tpl, DISPLACEMENT_MIN), DISPLACEMENT_MAX)


def interpolation_step(d):
    """k whole samples and p sixteenths of the displacement, rounded to 1/16 sample."""
    e = (d + 4) >> 3
    k = e >> 4
    return k, e - 16 * k


def interpolated_weight(template, centre, p, shift):
    """Weight of one finger from taps centre - 2 to centre + 1, taps outside 0..31 as 0."""
    taps = [template[u] if 0 <= u < TEMPLATE_TAPS else 0j for u in range(centre - 2, centre + 2)]
    weight = []
    for part in (lambda v: int(v.real), lambda v: int(v.imag)):
        total = sum(c * part(t) for c, t in zip(INTERPOLATION[p], taps))
        weight.append(min(max(total >> (8 + shift), -128), 127))
    return tuple(weight)


def weight_sets(template, taps, shift, d):
    """W_-1, W_0 and W_+1 for the displacement d, keyed -1, 0 and +1."""
    template = [template.get(t, 0j) if isinstance(template, dict) else template[t]
                for t in range(TEMPLATE_TAPS)]
    k, p = interpolation_step(d)
    return {j: [interpolated_weight(template, t - k + j, p, shift) for t in taps]
            for j in (-1, 0, 1)}


def set_choice(symbol_count, set_count):
    """The set of a symbol from the slip counts modulo 4 (j = 2 takes W_0)."""
    return {0: 0, 1: 1, 2: 0, 3: -1}[(symbol_count - set_count) % SLIP_COUNT_MOD]


class WeightRenewal:
    """Renewal schedule of nvu_dem, cycle by cycle.

    step() takes the state of one cycle: whether renewals may run (PHR, decode or
    payload state), the word read (valid, res_live, slip count q) and the template
    mean input with its valid level. in_force holds the sets and their slip count,
    or None while the scan set still combines.
    """

    def __init__(self, template, fingers=FINGERS):
        self.template = template
        self.taps, self.shift, self.scan = rake_fingers(template, fingers)
        self.latency = 12 * fingers + 5
        self.in_force = None
        self.running = None
        self.last = None
        self.starts = []

    def step(self, cycle, active, valid, res_live, count, res_tpl, res_valid):
        if self.running is not None and cycle >= self.running[0]:
            self.in_force = self.running[1:]
            self.running = None
        if self.running is not None or not (active and valid and res_valid):
            return
        d = displacement(res_live, res_tpl)
        if self.last is not None and abs(d - self.last[0]) < RENEW_STEP and count == self.last[1]:
            return
        self.last = (d, count)
        self.starts.append((cycle, d, count))
        sets = weight_sets(self.template, self.taps, self.shift, d)
        self.running = (cycle + self.latency, sets, count)

    def weights(self, symbol_count):
        """Weights that combine a symbol of the given slip count now."""
        if self.in_force is None:
            return self.scan
        sets, count = self.in_force
        return sets[set_choice(symbol_count, count)]
