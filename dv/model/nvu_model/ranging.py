# ============================================================================
# ranging.py : timestamp and first-path reference model
# ============================================================================

import math

import numpy as np

from . import cfo, cir, pulse, rx

# ----------------------------------------------------------------------------
# Time base
# ----------------------------------------------------------------------------

TIME_MOD = 1 << 40
TIME_HALF = 1 << 39
UNITS_PER_SAMPLE = 128
UNITS_PER_CYCLE = 1024

# First-path window ahead of PEAK_TAP
WINDOW_PRE = 24

# Timestamp tolerance at tap resolution, one sample
TAP_TOLERANCE = UNITS_PER_SAMPLE


def wrap(value):
    return value % TIME_MOD


def signed_difference(a, b):
    diff = (a - b) % TIME_MOD
    return diff - TIME_MOD if diff >= TIME_HALF else diff


# ----------------------------------------------------------------------------
# Channel truth
# ----------------------------------------------------------------------------

def arrival(link, rmarker, delay):
    """ADC-port time at the receiving device of a frame's RMARKER over one path.

    link holds the channel latency, the physical delay of the link (TX DAC to
    antenna plus antenna to RX ADC, time units), the time shifts that a
    deposit added to either device's system time and the two time maps: sample
    m of the pulse port is at sender cycle m/8 + tx_offset, sample n at the
    ADC port at receiver cycle n/8 + rx_offset. The channel refers each
    frame's drift to its RMARKER sample, so the offset adds no term here.
    """
    local = (rmarker - link.get("tx_shift", 0)) % TIME_MOD
    m = local / UNITS_PER_SAMPLE - 8 * link["tx_offset"]
    n = link["latency"] + m + delay + link.get("hw", 0.0) / UNITS_PER_SAMPLE
    return (UNITS_PER_SAMPLE * (n + 8 * link["rx_offset"]) + link.get("rx_shift", 0)) % TIME_MOD


def expected_rx_ts(link, tx_rmarker, first_delay, ant_rx):
    """Float RX timestamp: the ADC-port arrival less the RX antenna delay.

    With ANT_DLY.RX equal to the antenna-to-ADC delay this is the arrival at
    the antenna.
    """
    return (arrival(link, tx_rmarker, first_delay) - ant_rx) % TIME_MOD


def round_trip(t1, t2, t3, t4):
    """(t4 - t1) - (t3 - t2) with 40-bit wrap."""
    return signed_difference(t4, t1) - signed_difference(t3, t2)


# ----------------------------------------------------------------------------
# Timestamp
# ----------------------------------------------------------------------------

def rx_timestamp(rmarker, fp_index, peak_tap, ant_rx, res_rmarker=0, res_mean=0):
    """Sequencer formula for RX_TS, referred to the antenna."""
    return wrap(rmarker + fp_index - UNITS_PER_SAMPLE * peak_tap
                + (res_rmarker - res_mean) - ant_rx)


# ----------------------------------------------------------------------------
# Channel CIR, float
# ----------------------------------------------------------------------------

def cir_float(paths, offset, symbol, code_len):
    """Noise-free despread CIR of N taps, unit per accumulated symbol.

    paths: (delay, complex gain) with delays relative to the sample that the
    coarse timing puts on tap 0 (offset is added to every delay). The code
    has periodic autocorrelation Lc - 1 at zero shift.
    """
    taps = np.zeros(symbol, dtype=complex)
    k = np.arange(symbol)
    for delay, gain in paths:
        position = delay + offset
        # cyclic: the pulse wraps around the symbol
        for wrap_count in (-1, 0, 1):
            taps += gain * (code_len - 1) * pulse.pulse(k - position - wrap_count * symbol)
    return taps


def shape_match(measured, model):
    """Normalized correlation of two complex tap vectors, 0 to 1."""
    measured = np.asarray(measured, dtype=complex)
    model = np.asarray(model, dtype=complex)
    energy = np.linalg.norm(measured) * np.linalg.norm(model)
    if energy == 0:
        return 0.0
    return float(abs(np.vdot(model, measured)) / energy)


# ----------------------------------------------------------------------------
# RMARKER, bit-exact from the ADC samples
# ----------------------------------------------------------------------------

def front_end_samples(rows, chain, dc_shift=8, agc=(0, 16, 0x60, 0x18), nco_word=0,
                      loads=None):
    """Derotated samples of one chain from the ADC samples at the port.

    rows: (cycle, rx_en, lanes) with lanes a list of 16 (i, q) pairs, chain 0
    first, for consecutive cycles. The port cycle before the first rx_en
    cycle is the start cycle, which loads nco_word (NCO_INIT) and keeps it,
    as the offset loop does while hunting and for the whole frame under
    CFO_CFG.HOLD. loads, when given, maps the cycles of every NCO load to
    their words instead. Returns the port cycle of the first output sample
    and the I and Q samples, or None when nothing was received.
    """
    front = rx.FrontEnd(agc[0], agc[1], agc[2], agc[3], dc_shift)
    start = next(index for index, row in enumerate(rows) if row[1])
    samples_i = []
    samples_q = []
    first_cycle = None
    for index in range(start - 1, len(rows)):
        cycle, rx_en, lanes = rows[index]
        adc_i = [lanes[chain * 8 + k][0] for k in range(8)]
        adc_q = [lanes[chain * 8 + k][1] for k in range(8)]
        starting = index == start - 1
        if loads is None:
            load, word = starting, nco_word
        else:
            load, word = cycle in loads, loads.get(cycle, 0)
        out = front.step(adc_i, adc_q, rx_start=starting, rx_on=bool(rx_en), nco_load=load,
                         nco_word=word)
        if out["valid"]:
            if first_cycle is None:
                first_cycle = cycle
            samples_i.extend(out["i"])
            samples_q.extend(out["q"])
        elif first_cycle is not None:
            break
    if first_cycle is None:
        return None
    return first_cycle, samples_i, samples_q


def acquisition_peak(rows, chain, code, spread, combine, cfar, dc_shift=8,
                     agc=(0, 16, 0x60, 0x18), nco_word=0, loads=None):
    """Coarse peak time of a reception from the ADC samples at the port.

    Returns the peak time in time units and the detection record, or None
    without a detection.
    """
    stream = front_end_samples(rows, chain, dc_shift, agc, nco_word, loads)
    if stream is None:
        return None, None
    first_cycle, samples_i, samples_q = stream
    acquisition = rx.Acquisition(code, spread, combine, cfar)
    detection, _, _ = acquisition.run(samples_i, samples_q)
    if detection is None:
        return None, None
    peak_time = wrap(UNITS_PER_CYCLE * first_cycle + UNITS_PER_SAMPLE * detection["peak_sample"])
    return peak_time, detection


def accumulated_cir(samples_i, samples_q, start, count, code, spread, symbol, shift):
    """Despread CIR of count symbols from sample start, rounded and saturated as nvu_cir does."""
    end = start + count * symbol
    block_i = np.asarray(samples_i[start:end], dtype=np.int64).reshape(count, symbol).sum(axis=0)
    block_q = np.asarray(samples_q[start:end], dtype=np.int64).reshape(count, symbol).sum(axis=0)
    taps = []
    for block in (block_i, block_q):
        h = np.zeros(symbol, dtype=np.int64)
        for i, c in enumerate(code):
            if c:
                h += c * np.roll(block, -i * spread)
        if shift:
            h = (h + (1 << (shift - 1))) >> shift
        taps.append(np.clip(h, cir.CIR_MIN, cir.CIR_MAX))
    return [int(v) for v in taps[0]], [int(v) for v in taps[1]]


def rmarker_from_peak(peak_time, true_rmarker, symbol, spread):
    """The RMARKER is the coarse peak position of the symbol after the SFD.

    The coarse peak slot starts up to one slot and one sample of pulse spread
    before the true arrival, so the symbol is the one whose peak position lies
    in [true - (L + 1), true + 1] samples. N is larger than L + 2, so exactly
    one symbol qualifies.
    """
    distance = signed_difference(int(math.floor(true_rmarker)), peak_time) / UNITS_PER_SAMPLE
    count = math.floor((distance + 1) / symbol)
    return wrap(peak_time + UNITS_PER_SAMPLE * symbol * count)


# ----------------------------------------------------------------------------
# Noise-free timing frame at a steady offset
# ----------------------------------------------------------------------------

SFD_LENGTH = 8


class TimingFrame:
    """Residual, slips and accumulation of one frame at a steady offset.

    The offset tracker is locked on the word of the offset, and R runs
    from the detection at cycle 0 with slips from the reference capture
    on, as in the unit. The preamble CIR takes symbols of N samples from
    the capture, the last of them with the weight of its SFD element, and
    the RMARKER lies at the end of the SFD. truth(c) is the position of
    the path in samples against the receive timing in delayed cycle c, at
    the true offset, with the same slips.
    """

    def __init__(self, ppm, symbols=48, last_weight=-1, symbol=508, lead=600, segments=0):
        word_ppm = cfo.ppm_fixed(cfo.word_for_ppm(ppm))
        rate = cfo.drift_rate(word_ppm)
        self.ppm = ppm
        self.ppm_fit = int(round(ppm * 65536))
        self.capture = lead + cfo.RFE_DLY_CYCLES
        samples = symbols * symbol
        self.accumulated = list(range(self.capture, self.capture + (samples + 7) // 8))
        self.weights = [1 if (c - self.capture) * 8 < (symbols - 1) * symbol else last_weight
                        for c in self.accumulated]
        self.rmarker = self.capture + (samples + (SFD_LENGTH - 1) * symbol) // 8
        self.sts = [self.rmarker + d for g in range(segments)
                    for d in range(cfo.STS_GAP_CYCLES + cfo.STS_CYCLES * g,
                                   cfo.STS_CYCLES * (g + 1))]
        end = (self.sts[-1] if self.sts else self.rmarker) + 200

        # residual and slips, reference from the accumulated cycles so far
        drift = cfo.Drift()
        slips = {}
        low = high = None
        last = self.accumulated[-1]
        for cycle in range(end):
            taken = cycle - 2
            if self.capture <= taken <= last:
                value = drift.delayed(taken)
                low = value if low is None else min(low, value)
                high = value if high is None else max(high, value)
                drift.reference(low, high)
            slip = drift.step(rate, enabled=cycle >= self.capture + 2)
            if slip:
                slips[cycle + 1] = slip
        self.drift = drift
        self.slips = slips
        self.sets = cfo.DriftSets(self.capture, slips)
        for c, w in zip(self.accumulated, self.weights):
            self.sets.accumulate(c, w)
        self.sets.sts_cycles(self.rmarker, segments)
        template = [(c - self.capture) * 8 < cfo.TEMPLATE_SYMBOLS * symbol
                    for c in self.accumulated]
        self.reports = cfo.residual_reports(drift.delayed, self.accumulated, self.weights, template,
                                            self.sts)
        self.res_rmarker = cfo.residual_rmarker(drift.delayed(self.rmarker))
        self.drift_rx, self.drift_sts = self.sets.terms(self.ppm_fit, self.rmarker)

    def truth(self, cycle):
        cycle = np.asarray(cycle)
        slipped = np.array([self.sets.slips_delayed(int(c)) for c in np.ravel(cycle)])
        elapsed = np.ravel(cycle) - cfo.RFE_DLY_CYCLES
        return (-self.ppm * 8e-6 * elapsed - slipped).reshape(cycle.shape)

    def smear(self, sts=False, bins=48):
        """(residuals, weights) of the accumulated cycles in bins, each at its weighted mean.

        The weights sum to one, and the first moment is kept exactly.
        """
        cycles = self.sts if sts else self.accumulated
        weights = np.ones(len(cycles)) if sts else np.asarray(self.weights, dtype=float)
        residual = self.truth(np.array(cycles))
        edges = np.linspace(residual.min(), residual.max() + 1e-9, bins + 1)
        which = np.clip(np.digitize(residual, edges) - 1, 0, bins - 1)
        mass = np.bincount(which, weights, bins)
        moment = np.bincount(which, weights * residual, bins)
        used = mass != 0
        return moment[used] / mass[used], mass[used] / weights.sum()

    def cir(self, position, gain, taps, cycles=None, weights=None):
        """Noise-free complex CIR of one path, the pulse averaged over the cycles with their
        weights; position is the path's tap at zero residual."""
        cycles = self.accumulated if cycles is None else cycles
        weights = self.weights if weights is None else weights
        residual = self.truth(np.array(cycles))
        k = np.arange(taps)
        shape = (np.asarray(weights, dtype=float)[:, None]
                 * pulse.pulse(k[None, :] - position - residual[:, None])).sum(axis=0)
        return gain * shape / len(cycles)
