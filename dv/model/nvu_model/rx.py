# ============================================================================
# rx.py : receive front end and acquisition, bit-exact and float
# ============================================================================

import math

import numpy as np

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
RFE_LAT = 5
RFE_DLY_CYC = 96
AFE_GAIN_LAT = 4
GAIN_WORD_LAT = 4
STEP_SAMPLE_LAT = GAIN_WORD_LAT + AFE_GAIN_LAT
AGC_WIN = 64
AGC_HOLD = 8
AGC_GAIN_RST = 16
AGC_GAIN_MAX = 31
DC_FRAC = 18
DC_INC_SHIFT = 15
DC_ACC_MIN = -(1 << 26)
DC_ACC_MAX = (1 << 26) - 1
DC_DELAY = 4
ROT_AMP = 511
NCO_BITS = 24
CLIP_MAX = 65535
ACQ_CORR_LAT = 68
ACQ_DIRTY = 69
ACQ_DET_LAT = 75
ACQ_Q_MAX = 15
NOISE_MAX = (1 << 24) - 1
RESCALE = {-4: 128, -3: 181, -2: 256, -1: 362, 0: 512, 1: 724, 2: 1024, 3: 1448}

PH_RX_HUNT = 7

SIN_TABLE = [round(ROT_AMP * math.sin(2 * math.pi * a / 256)) for a in range(256)]
COS_TABLE = [round(ROT_AMP * math.cos(2 * math.pi * a / 256)) for a in range(256)]


def clamp(value, low, high):
    return min(max(value, low), high)


# ----------------------------------------------------------------------------
# nvu_rfe, bit-exact
# ----------------------------------------------------------------------------

class FrontEnd:
    """One nvu_rfe. step() takes the inputs of one port cycle.

    The DC loop runs on I and Q separately with the same arithmetic. The
    returned dict holds the output that leaves RFE_LAT cycles later.
    """

    def __init__(self, agc_en, agc_init, agc_high, agc_low, dc_shift):
        self.agc_en = agc_en
        self.agc_init = agc_init
        self.agc_high = agc_high
        self.agc_low = agc_low
        self.dc_shift = dc_shift
        self.gain = AGC_GAIN_RST
        self.hold = 0
        self.window = 0
        self.peak = 0
        self.frozen = False
        self.acc = [0, 0]
        self.pending = []
        self.phase = 0
        self.word = 0
        self.running = False
        self.clips = 0

    def step(self, adc_i, adc_q, rx_start=False, rx_on=True, abort=False, frame_end=False,
             detect=False, phase=PH_RX_HUNT, nco_load=False, nco_word=0):
        valid = self.running and rx_on and not abort
        if abort:
            self.running = False

        # DC estimate from the increments up to four cycles back
        while len(self.pending) > DC_DELAY - 1:
            increment = self.pending.pop(0)
            for part in range(2):
                self.acc[part] = clamp(self.acc[part] + increment[part],
                                       DC_ACC_MIN, DC_ACC_MAX)
        dc = [a >> DC_FRAC for a in self.acc]
        y_i = [2 * x - dc[0] for x in adc_i]
        y_q = [2 * x - dc[1] for x in adc_q]

        # rotator
        out_i = []
        out_q = []
        for k in range(8):
            address = ((self.phase + k * self.word + (1 << 15)) % (1 << NCO_BITS)) >> 16
            c = COS_TABLE[address]
            s = SIN_TABLE[address]
            u_i = y_i[k] * c + y_q[k] * s
            u_q = y_q[k] * c - y_i[k] * s
            out_i.append(clamp((u_i + 256) >> 9, -512, 511))
            out_q.append(clamp((u_q + 256) >> 9, -512, 511))
        nco_phase = self.phase

        # clip count
        if valid:
            clipped = sum(1 for a, b in zip(adc_i, adc_q)
                          if a in (-128, 127) or b in (-128, 127))
            self.clips = min(self.clips + clipped, CLIP_MAX)

        # AGC
        step = 0
        if valid:
            if self.hold > 0:
                self.hold -= 1
            else:
                level = max(max(abs(a), abs(b)) for a, b in zip(adc_i, adc_q))
                self.peak = level if self.window == 0 else max(self.peak, level)
                closing = self.window == AGC_WIN - 1
                self.window = 0 if closing else self.window + 1
                if (closing and self.agc_en and phase == PH_RX_HUNT and not self.frozen
                        and not detect):
                    if self.peak > self.agc_high and self.gain > 0:
                        step = -1
                    elif self.peak < self.agc_low and self.gain < AGC_GAIN_MAX:
                        step = 1
                    if step:
                        self.gain += step
                        self.hold = AGC_HOLD
        if self.running or valid:
            if frame_end or abort:
                self.frozen = False
            elif detect:
                self.frozen = True

        # DC increment of this cycle
        if valid:
            scale = 1 << (DC_INC_SHIFT - self.dc_shift)
            self.pending.append((sum(y_i) * scale, sum(y_q) * scale))
        else:
            self.pending.append((0, 0))

        # NCO for the next cycle
        self.phase = (self.phase + 8 * self.word) % (1 << NCO_BITS)
        if nco_load:
            self.word = nco_word

        # operation start acts from the next port cycle
        if rx_start:
            self.gain = self.agc_init
            self.hold = AGC_HOLD
            self.window = 0
            self.peak = 0
            self.frozen = False
            self.acc = [0, 0]
            self.pending = []
            self.clips = 0
            self.phase = 0
            self.running = True

        return {"valid": valid, "i": out_i, "q": out_q, "step": step, "gain": self.gain,
                "nco_phase": nco_phase, "clips": self.clips}


# ----------------------------------------------------------------------------
# nvu_acq, bit-exact and float
# ----------------------------------------------------------------------------

def code_elements(words, length):
    values = {0: 0, 1: 1, 2: 0, 3: -1}
    return [values[(words >> (2 * i)) & 3] for i in range(length)]


def requantize(values):
    values = np.asarray(values, dtype=np.int64)
    return np.clip((values + 8) >> 4, -ACQ_Q_MAX, ACQ_Q_MAX)


def correlate(samples, code, spread, exact=True):
    """corr(m) for every m whose window lies inside the run."""
    samples = np.asarray(samples)
    span = (len(code) - 1) * spread
    # output cycle X needs run cycle X + 63 whatever the code length
    count = min(len(samples) - span, len(samples) // 8 * 8 - 63 * 8)
    if count <= 0:
        return np.zeros(0, dtype=samples.dtype)
    out = np.zeros(count, dtype=np.int64 if exact else float)
    for i, c in enumerate(code):
        if c:
            out = out + c * samples[i * spread:i * spread + count]
    return out


def magnitude(corr_i, corr_q, exact=True):
    if not exact:
        return np.hypot(corr_i, corr_q)
    a = np.abs(corr_i)
    b = np.abs(corr_q)
    return np.maximum(a, b) + (np.minimum(a, b) >> 1)


def round_statistics(mag, code_len, spread, combine):
    """R(r, j) for every complete round of the magnitude stream."""
    symbol = code_len * spread
    rounds = len(mag) // (combine * symbol)
    used = mag[:rounds * combine * symbol]
    slots = used.reshape(rounds, combine, code_len, spread).sum(axis=(1, 3))
    return slots


class Acquisition:
    """Detection over one run.

    samples_i/q: requantized or float samples of the run, m = 0, 1, ...
    steps: list of (run cycle Y, delta) gain steps of the selected chain.
    """

    def __init__(self, code, spread, combine, cfar):
        self.code = code
        self.length = len(code)
        self.spread = spread
        self.symbol = self.length * spread
        self.combine = combine
        self.cfar = cfar
        self.floor = combine * self.symbol >> 2

    def run(self, samples_i, samples_q, steps=(), exact=True):
        if exact:
            q_i = requantize(samples_i)
            q_q = requantize(samples_q)
        else:
            q_i = np.asarray(samples_i, dtype=float) / 16.0
            q_q = np.asarray(samples_q, dtype=float) / 16.0
        corr_i = correlate(q_i, self.code, self.spread, exact)
        corr_q = correlate(q_q, self.code, self.spread, exact)
        mag = magnitude(corr_i, corr_q, exact)
        stats = round_statistics(mag, self.length, self.spread, self.combine)
        round_len = self.combine * self.symbol

        # events in correlator-cycle order: rounds end, steps rescale
        events = []
        for r in range(len(stats)):
            last_cycle = ((r + 1) * round_len - 1) // 8
            events.append((last_cycle, 1, "round", r))
        merged = []
        for cycle_y, delta in sorted(steps):
            if merged and cycle_y - ACQ_DIRTY <= merged[-1][0]:
                merged[-1] = (cycle_y, clamp(merged[-1][1] + delta, -4, 3))
            else:
                merged.append((cycle_y, clamp(delta, -4, 3)))
        for cycle_y, delta in merged:
            events.append((cycle_y - ACQ_DIRTY, 0, "rescale", delta))
        events.sort(key=lambda e: (e[0], e[1]))

        dirty_cycles = [(y - ACQ_DIRTY, y) for y, _ in steps]
        noise = None
        need_clean = False
        pending = False
        detection = None
        history = []
        for _, _, kind, value in events:
            if kind == "rescale":
                if noise is not None:
                    noise = min((noise * RESCALE[value]) >> 9, NOISE_MAX) if exact \
                        else noise * 2 ** (value / 2)
                continue
            r = value
            first_cycle = r * round_len // 8
            last_cycle = ((r + 1) * round_len - 1) // 8
            dirty = any(lo <= last_cycle and first_cycle <= hi for lo, hi in dirty_cycles)
            peak = stats[r].max()
            slot = int(np.argmax(stats[r]))
            total = min(int(stats[r].sum()), NOISE_MAX) if exact else stats[r].sum()
            record = {"round": r, "peak": peak, "slot": slot, "sum": total,
                      "dirty": dirty, "noise": noise, "detect": False}
            passed = False
            if dirty:
                need_clean = True
            elif noise is None:
                # the first clean round is tested against its own sum
                passed = self.test(peak, total, exact) and detection is None
                noise = int(total) if exact else total
                need_clean = False
            elif need_clean:
                noise = self.update(noise, total, exact)
                need_clean = False
            else:
                passed = self.test(peak, noise, exact) and detection is None
                hit = passed and pending
                if hit:
                    record["detect"] = True
                    detection = dict(record)
                    detection["peak_sample"] = ((r + 1) * self.combine - 1) * self.symbol \
                        + slot * self.spread
                    detection["last_cycle"] = last_cycle
                noise = self.update(noise, total, exact)
            pending = passed and detection is None
            history.append(record)
        return detection, history, stats

    def test(self, peak, noise, exact):
        if exact:
            return self.length * 16 * int(peak) > self.cfar * max(int(noise), self.floor)
        return self.length * 16 * peak > self.cfar * max(noise, self.floor)

    @staticmethod
    def update(noise, total, exact):
        if exact:
            return int(noise) + ((int(total) - int(noise)) >> 2)
        return noise + (total - noise) / 4.0
