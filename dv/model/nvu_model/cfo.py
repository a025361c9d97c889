# ============================================================================
# cfo.py : offset tracker reference model, bit-exact and float
# ============================================================================

import cmath
import math

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

CARRIER_RATIO = 13
SCALE_DEFAULT = 19231
KP_DEFAULT = 3
KI_DEFAULT = 7
RATE_CONSTANT = 17180
STS_NORM = 16384
DATA_NORM = 32768
COARSE_MIN = 4
COARSE_PSR_MIN = 64
COARSE_SHORT = 4
SLIP_MIN_CYCLES = 256
ONE_SAMPLE = 1 << 27
HALF_SAMPLE = 1 << 26
SLIP_MARGIN = 8
TEMPLATE_SYMBOLS = 64
NCO_MOD = 1 << 24
MEAN_MAX = (1 << 15) - 1
RFE_DLY_CYCLES = 96

CORDIC_STEPS = 16
CORDIC_ANGLES = [round((1 << 20) * math.atan(2.0 ** -i) / (2 * math.pi))
                 for i in range(CORDIC_STEPS)]

# Per symbol length: RS, RB, projections per block B, DIFF projections of the coarse sum K,
# wide first updates
MODES = {
    62: (270600, 33825, 8, 12, True),
    124: (135300, 33825, 4, 6, True),
    254: (66052, 33026, 2, 4, False),
    508: (33026, 33026, 1, 4, False),
}

# Shifts (sp, si) of the first updates in the modes with wide first updates
WIDE_SHIFTS = [(0, 0), (1, 2), (1, 2), (1, 2)]

# Gear ladder of blocks and STS partial sums: gear g >= 1 starts at update 2^(g + 2) and takes
# one more proportional and two more integral shifts than gear g - 1, up to the last shifts that
# KP and KI set, which keep sp two below si
GEAR_FIRST_SP = 1
GEAR_FIRST_SI = 3
GEAR_SETTLED = 12
KP_MIN = 2
KI_MIN = 4
LAST_GEAR_GAP = 2

# Shifts of every data phase update, whatever KP and KI
DATA_SHIFT_P = 3
DATA_SHIFT_I = 7


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def config_fields(word):
    """SCALE, KP, KI and HOLD of CFO_CFG, zero fields selecting the defaults."""
    scale = word & 0xFFFF or SCALE_DEFAULT
    kp = (word >> 16) & 0xF or KP_DEFAULT
    ki = (word >> 20) & 0xF or KI_DEFAULT
    hold = (word >> 24) & 1
    return scale, kp, ki, hold


def scale_for(carrier_ratio):
    return round((1 << 22) / (carrier_ratio * (1 << 24) * 1e-6))


# ----------------------------------------------------------------------------
# Angle
# ----------------------------------------------------------------------------

def cordic(x, y):
    """Vectoring CORDIC: signed 16-bit angle (2^16 per turn) and magnitude."""
    x = signed(x, 28)
    y = signed(y, 28)
    if x < 0:
        x, y, z = -x, -y, 1 << 19
    else:
        z = 0
    for i in range(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ANGLES[i]
    return signed((z + 8) >> 4, 16), x


def cordic_angle(x, y):
    return cordic(x, y)[0]


def angle_float(x, y):
    """The same angle in float, 2^16 per turn."""
    return math.atan2(y, x) / (2 * math.pi) * 65536.0


# ----------------------------------------------------------------------------
# Coarse word and loop
# ----------------------------------------------------------------------------

def coarse_symbols(symbol, psr=COARSE_PSR_MIN):
    """K of the mode, or K = 4 in every mode for a preamble of fewer than 64 symbols."""
    return MODES[symbol][3] if psr >= COARSE_PSR_MIN else COARSE_SHORT


def coarse_word(word, diff_i, diff_q, symbol, psr=COARSE_PSR_MIN):
    """Wc from the sum of the first K DIFF projections, or W below the magnitude floor."""
    rs = MODES[symbol][0]
    count = coarse_symbols(symbol, psr)
    angle, size = cordic(diff_i + count // 2, diff_q + count // 2)
    if size < COARSE_MIN * count:
        return word % NCO_MOD
    return (word + ((angle * rs) >> 16)) % NCO_MOD


def coarse_word_float(word, diff, symbol):
    return word + angle_float(diff.real, diff.imag) / 65536.0 * NCO_MOD / symbol


def fit_word(reference, quotient):
    """Word of a fitted slope: W_0 plus q rounded from 2^-8 LSB."""
    return (reference + ((quotient + 128) >> 8)) % NCO_MOD


def last_shifts(kp=KP_DEFAULT, ki=KI_DEFAULT):
    """(sp, si) at the top of the gear ladder, KP and KI as CFO_CFG holds them after the zero
    fields have selected the defaults."""
    shift_i = max(ki, KI_MIN)
    return min(max(kp, KP_MIN), shift_i - LAST_GEAR_GAP), shift_i


def gear_of(updates):
    """Gear after k updates: 0 below 8, then one more at every power of two."""
    return min((updates >> 3).bit_length(), GEAR_SETTLED)


def gear_shifts(gear, kp=KP_DEFAULT, ki=KI_DEFAULT):
    """(sp, si) of a projection block or STS partial sum in its gear."""
    last_p, last_i = last_shifts(kp, ki)
    return min(GEAR_FIRST_SP + gear, last_p), min(GEAR_FIRST_SI + 2 * gear, last_i)


def round_shift(value, shift):
    """Shift that rounds half up, formed on 21 bits."""
    if shift == 0:
        return value
    return signed(value + (1 << (shift - 1)), 21) >> shift


class Loop:
    """Second-order loop of the fine phase detectors, from one coarse word."""

    def __init__(self, coarse, kp=KP_DEFAULT, ki=KI_DEFAULT, wide=False):
        self.coarse = coarse
        self.kp = kp
        self.ki = ki
        self.wide = wide
        self.integral = 0
        self.updates = 0
        self.frequency = coarse
        self.word = coarse
        self.mean_magnitude = 0
        self.sts_reference = None

    def update(self, angle, norm, settled=False, shifts=None):
        gear = GEAR_SETTLED if settled else gear_of(self.updates)
        shift_p, shift_i = gear_shifts(gear, self.kp, self.ki)
        if self.wide and not settled and self.updates < len(WIDE_SHIFTS):
            shift_p, shift_i = WIDE_SHIFTS[self.updates]
        if shifts is not None:
            shift_p, shift_i = shifts
        error = (angle * norm) >> 16
        self.integral = signed(self.integral + round_shift(error, shift_i), 26)
        self.frequency = (self.coarse + self.integral) % NCO_MOD
        self.word = (self.coarse + self.integral + round_shift(error, shift_p)) % NCO_MOD
        self.updates += 1
        return self.word

    def block(self, values, symbol):
        """One projection block: polarity removed, summed, gated by magnitude, angle taken."""
        total_i = 0
        total_q = 0
        for value_i, value_q in values:
            if value_i < 0:
                value_i, value_q = -value_i, -value_q
            total_i += value_i
            total_q += value_q
        angle, size = cordic(total_i, total_q)
        if self.mean_magnitude and 4 * size < self.mean_magnitude:
            return self.word
        if self.mean_magnitude == 0:
            self.mean_magnitude = size
        else:
            step = signed(size - self.mean_magnitude, 30) >> 3
            self.mean_magnitude = (self.mean_magnitude + step) & ((1 << 29) - 1)
        return self.update(angle, MODES[symbol][1])

    def data(self, angle):
        """One data phase error, at the fixed data shifts whatever k, KP and KI."""
        return self.update(angle, DATA_NORM, shifts=(DATA_SHIFT_P, DATA_SHIFT_I))

    def load_fit(self, reference, quotient):
        """F, W and I from a finished fit: reference word W_0 and quotient q."""
        self.frequency = fit_word(reference, quotient)
        self.word = self.frequency
        self.integral = signed(signed(self.frequency - self.coarse, 24), 26)
        return self.word

    def sts(self, value_i, value_q):
        """One STS partial sum; the first of a frame is the phase reference."""
        angle = cordic_angle(value_i, value_q)
        if self.sts_reference is None:
            self.sts_reference = angle
            return self.word
        return self.update(signed(angle - self.sts_reference, 16), STS_NORM)


# ----------------------------------------------------------------------------
# Offset, drift and residual reports
# ----------------------------------------------------------------------------

def ppm_fixed(frequency, scale=SCALE_DEFAULT):
    """P in 2^-16 ppm from the frequency estimate F."""
    value = (signed(frequency, 24) * scale) >> 6
    return max(min(value, (1 << 31) - 1), -(1 << 31))


def drift_rate(ppm):
    """Residual change per cycle, 2^-20 of 1/128 sample."""
    return -((ppm * RATE_CONSTANT) >> 20)


def ppm_float(frequency, carrier_ratio=CARRIER_RATIO):
    return signed(frequency, 24) / (carrier_ratio * NCO_MOD * 1e-6)


def word_for_ppm(ppm, carrier_ratio=CARRIER_RATIO):
    return int(math.floor(ppm * 1e-6 * carrier_ratio * NCO_MOD + 0.5)) % NCO_MOD


def residual_mean(total, count):
    """cfo_res_mean from the sum and count of the 1/16-unit residuals."""
    if count <= 0:
        return 0
    quotient = min((abs(total) + 8 * count) // (16 * count), MEAN_MAX)
    return -quotient if total < 0 else quotient


def weighted_sums(total, count, symbols, negative, zero):
    """Sum and count with the last symbols at their CIR weights.

    symbols holds (sum, count) of the last started symbols, newest first, and
    negative and zero are the history masks of the SFD elements -1 and 0.
    """
    for index, (symbol_sum, symbol_count) in enumerate(symbols):
        loss = 2 if negative >> index & 1 else 1 if zero >> index & 1 else 0
        total -= loss * symbol_sum
        count -= loss * symbol_count
    return total, count


WIDTH_MAX = 255


def smear_width(count, total, squares):
    """Width of the box with the variance of the residuals, 1/128 sample.

    count, total and squares are n, S and Q of R_d (1/2048 sample) over the
    set, each cycle at its CIR weight.
    """
    if count <= 0:
        return 0
    variance = count * squares - total * total
    if variance <= 0:
        return 0
    root = math.isqrt(12 * variance)
    return min(WIDTH_MAX, (root + 8 * count) // (16 * count))


def residual_reports(delayed, cycles, weights, template, sts_cycles=()):
    """cfo_res_mean, cfo_res_span, cfo_res_tpl, cfo_res_sts and cfo_span_sts.

    delayed maps a delayed cycle to R_d, cycles and weights are the
    accumulated cycles with their CIR weights, and template marks the cycles
    of the symbols that the SFD template holds.
    """
    values = [delayed(c) for c in cycles]
    total = sum(w * v for w, v in zip(weights, values))
    squares = sum(w * v * v for w, v in zip(weights, values))
    count = sum(weights)
    template_total = sum(w * v for w, v, t in zip(weights, values, template) if t)
    template_count = sum(w for w, t in zip(weights, template) if t)
    reports = {"res_mean": residual_mean(total, count),
               "res_span": smear_width(count, total, squares),
               "res_tpl": residual_mean(template_total, template_count),
               "res_sts": 0, "span_sts": 0}
    sts_values = [delayed(c) for c in sts_cycles]
    if sts_values:
        reports["res_sts"] = residual_mean(sum(sts_values), len(sts_values))
        reports["span_sts"] = smear_width(len(sts_values), sum(sts_values),
                                          sum(v * v for v in sts_values))
    return reports


def residual_rmarker(delayed):
    return (delayed + 8) >> 4


def residual_live(delayed):
    """cfo_res_live of a cycle from its delayed residual R_d."""
    return (delayed + 8) >> 4


# ----------------------------------------------------------------------------
# Drift terms of the timestamps
# ----------------------------------------------------------------------------

DRIFT_TIME_MAX = (1 << 20) - 1
DRIFT_MAX = (1 << 18) - 1
DRIFT_STEP = 8
STS_CYCLES = 4160
STS_GAP_CYCLES = 64


def fit_rate(ppm_fit):
    """rate_f from P_f, 2^-20 of 1/128 sample per cycle."""
    return signed(-((ppm_fit * RATE_CONSTANT) >> 20), 28)


def drift_change(rate, count, time_sum, slip_sum, time_rmarker, slips_rmarker):
    """X of one set, n times the drift to the RMARKER in 2^-17 of 1/1024 sample."""
    elapsed = signed(count * time_rmarker - time_sum, 44)
    slipped = signed(count * slips_rmarker - slip_sum, 40)
    return signed(rate * elapsed - (slipped << 27), 72)


def drift_term(rate, count, time_sum, slip_sum, time_rmarker, slips_rmarker):
    """One drift term in 1/1024 sample from the count, T sum and K sum of its set, floored."""
    if count <= 0:
        return 0
    change = drift_change(rate, count, time_sum, slip_sum, time_rmarker, slips_rmarker)
    return max(min(change // (count << 17), DRIFT_MAX), -DRIFT_MAX)


def drift_fallback(res_rmarker, res_mean):
    return max(min(DRIFT_STEP * (res_rmarker - res_mean), DRIFT_MAX), -DRIFT_MAX)


def sts_set(rmarker, segments):
    """Delayed cycles of the STS set: each segment after its gap, in whole cycles."""
    return [rmarker + offset for segment in range(segments)
            for offset in range(STS_GAP_CYCLES + STS_CYCLES * segment, STS_CYCLES * (segment + 1))]


class DriftSets:
    """T and K_d of the delayed cycles and the preamble and STS sums over them.

    Cycles are clock cycles of the unit, and the delayed cycle t is the one
    whose samples rfe_dly_cyc(t) tags. capture is the cycle of the reference
    capture, slips maps the cycle in which cfo_slip is high to +1 (REPEAT) or
    -1 (SKIP), and detect is the cycle of acq_detect, after which K counts.
    """

    def __init__(self, capture, slips, detect=None):
        self.capture = capture
        self.slip_cycles = sorted((cycle, sign) for cycle, sign in slips.items()
                                  if detect is None or cycle > detect)
        self.count = 0
        self.time_sum = 0
        self.slip_sum = 0
        self.sts_count = 0
        self.sts_time_sum = 0
        self.sts_slip_sum = 0

    def time(self, cycle):
        return min(max(cycle - self.capture, 0), DRIFT_TIME_MAX)

    def slips_delayed(self, cycle):
        """K_d of a delayed cycle, the slips up to 96 cycles earlier, 16 bits wrapping."""
        total = sum(sign for slip_cycle, sign in self.slip_cycles
                    if slip_cycle <= cycle - RFE_DLY_CYCLES)
        return signed(total, 16)

    def slips_marker(self, cycle, lane=0, skip=0, lanes=None):
        """K_m of the RMARKER capture in delayed cycle cycle, 16 bits wrapping.

        lane is sfd_rmarker[9:7] and skip is sfd_rmarker_skip, so the slip
        boundary B lies lane + skip samples after lane 0 of the capture cycle.
        K_m counts exactly the slips whose first sample lies at or before B. A
        slip applies from its lane (lanes maps a slip cycle to it, 0 when
        absent) of the delayed cycle 96 cycles after cfo_slip.
        """
        lanes = lanes or {}
        boundary = lane + skip
        total = sum(sign for slip_cycle, sign in self.slip_cycles
                    if 8 * (slip_cycle + RFE_DLY_CYCLES - cycle) + lanes.get(slip_cycle, 0)
                    <= boundary)
        return signed(total, 16)

    def marker_step(self, cycle, lane=0, skip=0, lanes=None):
        """Correction of R_d(cycle) to the residual at the RMARKER, 1/16 unit.

        R_d of the capture cycle carries every slip of that cycle. The slips
        that K_m counts and K_d(cycle) does not, or the reverse, move r_m by a
        sample each, down for REPEAT and up for SKIP.
        """
        extra = (self.slips_marker(cycle, lane, skip, lanes) - self.slips_delayed(cycle))
        return -signed(extra, 16) * (ONE_SAMPLE >> 16)

    def accumulate(self, cycle, weight=1):
        """A delayed cycle that entered the CIR with its symbol's weight (1, 0 or -1)."""
        self.count += weight
        self.time_sum += weight * self.time(cycle)
        self.slip_sum += weight * self.slips_delayed(cycle)

    def sts_cycles(self, rmarker, segments):
        for cycle in sts_set(rmarker, segments):
            self.sts_count += 1
            self.sts_time_sum += self.time(cycle)
            self.sts_slip_sum += self.slips_delayed(cycle)

    def exact_rx(self, ppm_fit, rmarker, lane=0, skip=0):
        """cfo_drift_rx before its floor, 1/1024 sample."""
        change = drift_change(fit_rate(ppm_fit), self.count, self.time_sum, self.slip_sum,
                              self.time(rmarker), self.slips_marker(rmarker, lane, skip))
        return change / (self.count << 17) if self.count > 0 else 0.0

    def terms(self, ppm_fit, rmarker, res_rmarker=0, res_mean=0, res_sts=0, lane=0, skip=0,
              lanes=None):
        """(cfo_drift_rx, cfo_drift_sts); ppm_fit None falls back to the residuals of F.

        rmarker is the delayed cycle of the RMARKER capture, and lane, skip and
        lanes place the slip boundary as in slips_marker.
        """
        if ppm_fit is None:
            return drift_fallback(res_rmarker, res_mean), drift_fallback(res_rmarker, res_sts)
        rate = fit_rate(ppm_fit)
        time_rmarker = self.time(rmarker)
        slips_rmarker = self.slips_marker(rmarker, lane, skip, lanes)
        return (drift_term(rate, self.count, self.time_sum, self.slip_sum, time_rmarker,
                           slips_rmarker),
                drift_term(rate, self.sts_count, self.sts_time_sum, self.sts_slip_sum,
                           time_rmarker, slips_rmarker))


def drift_float(ppm, cycles, weights, rmarker, slips=()):
    """Float drift term in 1/128 sample at a true offset (the unit's terms are in 1/1024).

    cycles and weights describe the accumulated delayed cycles, rmarker is
    the RMARKER cycle and slips lists (delayed cycle, +1 REPEAT or -1 SKIP).
    """
    total = sum(weights)
    mean_time = sum(w * c for w, c in zip(weights, cycles)) / total
    mean_slips = sum(w * sum(s for at, s in slips if at <= c)
                     for w, c in zip(weights, cycles)) / total
    slips_rmarker = sum(s for at, s in slips if at <= rmarker)
    rate = -ppm * 1e-6 * 8 * 128
    return rate * (rmarker - mean_time) - 128 * (slips_rmarker - mean_slips)


class Drift:
    """Residual R and slips, cycle by cycle, from the detection on.

    Slips keep R within half a sample of the middle of the range that the
    residuals of the first TEMPLATE_SYMBOLS accumulated symbols span (low and
    high, 1/16 unit, zero before the accumulation). After a slip the opposite threshold lies one margin further
    out until R is back inside the band by the margin.
    """

    def __init__(self, margin=SLIP_MARGIN):
        self.margin = margin << 21
        self.residual = 0
        self.low = 0
        self.high = 0
        self.armed_late = True
        self.armed_early = True
        self.hold = 0
        self.slips = 0
        self.history = []

    def reference(self, low, high):
        self.low = low
        self.high = high

    def rearm(self):
        self.armed_late = True
        self.armed_early = True

    def restart(self):
        """sfd_restart: R, K and the hold-off run on, the slip count and the reference clear.

        The caller disables slips until two cycles after the next reference
        capture, which arms both thresholds again.
        """
        self.low = 0
        self.high = 0
        self.slips = 0

    def lead(self):
        """Twice the distance of R from the middle of the range."""
        return 2 * self.residual - ((self.low + self.high) << 16)

    def step(self, rate, enabled=True):
        """One cycle. Returns +1 (REPEAT), -1 (SKIP) or 0 for the slip of the next cycle."""
        lead = self.lead()
        late = lead >= ONE_SAMPLE + (0 if self.armed_late else self.margin)
        early = lead <= -ONE_SAMPLE - (0 if self.armed_early else self.margin)
        slip = 1 if late else -1 if early else 0
        if not enabled or self.hold:
            slip = 0
        if slip:
            self.hold = SLIP_MIN_CYCLES - 1
            self.slips = max(min(self.slips + slip, 32767), -32768)
            if slip > 0:
                self.armed_early = False
            else:
                self.armed_late = False
        else:
            self.hold = max(self.hold - 1, 0)
            if lead >= self.margin - ONE_SAMPLE:
                self.armed_early = True
            if lead <= ONE_SAMPLE - self.margin:
                self.armed_late = True
        self.history.append(self.residual >> 16)
        self.residual = self.residual + rate - slip * ONE_SAMPLE
        return slip

    def delayed(self, cycle, latency=96):
        """V of the cycle that the delayed stream carries in this cycle."""
        index = cycle - latency
        return self.history[index] if 0 <= index < len(self.history) else 0


# ----------------------------------------------------------------------------
# Least-squares offset
# ----------------------------------------------------------------------------

FIT_LAG_CYCLES = 125
FIT_TIME_SHIFT = 4
FIT_COUNT_MAX = (1 << 13) - 1
FIT_TIME_MAX = (1 << 16) - 1
FIT_PHASE_BITS = 40
FIT_QUOTIENT_SHIFT = 9
FIT_QUOTIENT_MAX = (1 << 31) - 1
FIT_PPM_SHIFT = 14
FIT_CLOSE_WAIT = 64
FIT_TEMPLATE_MAX = 64
SOURCE_BLOCK = 0
SOURCE_STS = 1

# Template weight of a projection onto n windows, round(2^15 / (n + 1))
TEMPLATE_WEIGHTS = [0] + [round(32768 / (n + 1)) for n in range(1, FIT_TEMPLATE_MAX)]


def template_weight(count):
    return TEMPLATE_WEIGHTS[count] if count < FIT_TEMPLATE_MAX else 0


def block_weights(first_count, size):
    """H and G of a block whose projections have template counts first_count and on."""
    total = 0
    inner = 0
    for index in range(size):
        inner += total
        total += template_weight(first_count + index)
    return total, inner // size


def fit_slope_float(points):
    """One slope and an intercept per source over (source, time, phase) points."""
    numerator = 0.0
    denominator = 0.0
    for source in {point[0] for point in points}:
        times = [t for s, t, _ in points if s == source]
        phases = [p for s, _, p in points if s == source]
        if len(times) < 2:
            continue
        mean_t = sum(times) / len(times)
        mean_p = sum(phases) / len(phases)
        numerator += sum((t - mean_t) * (p - mean_p) for t, p in zip(times, phases))
        denominator += sum((t - mean_t) ** 2 for t in times)
    return numerator / denominator if denominator else None


class Words:
    """Lagged NCO word: a load in cycle l reaches it in cycle l + FIT_LAG_CYCLES + 1."""

    def __init__(self, begin, word):
        self.changes = [(begin + 1, signed(word, 24))]

    def load(self, cycle, word):
        self.changes.append((cycle + FIT_LAG_CYCLES + 1, signed(word, 24)))

    def at(self, cycle):
        word = self.changes[0][1]
        for start, value in self.changes:
            if start > cycle:
                break
            word = value
        return word

    def theta(self, first, cycle):
        """Sum of 8 (W_d - W_d(first)) over the cycles after first and before cycle."""
        reference = self.at(first)
        total = 0
        for index, (start, word) in enumerate(self.changes):
            stop = self.changes[index + 1][0] if index + 1 < len(self.changes) else cycle
            low = max(start, first + 1)
            high = min(stop, cycle)
            if high > low:
                total += 8 * signed(word - reference, 24) * (high - low)
        return signed(total, FIT_PHASE_BITS)


class Fit:
    """Bit-exact running sums, centred products and quotient of the fit."""

    def __init__(self):
        self.sums = [[0, 0, 0, 0, 0] for _ in range(2)]
        self.alpha = 0
        self.first = None
        self.reference = 0

    def add(self, source, cycle, angle, words, weights=(0, 0)):
        """One accepted update leaving the CORDIC in cycle, with its angle and block weights."""
        sums = self.sums[source]
        if sums[0] == FIT_COUNT_MAX:
            return
        if self.first is None:
            self.first = cycle
            self.reference = words.at(cycle)
        elapsed = min(cycle - self.first, (1 << 20) - 1)
        time = elapsed >> FIT_TIME_SHIFT
        theta = words.theta(self.first, cycle)
        phase = (theta >> 8) + angle
        if source == SOURCE_BLOCK:
            phase += self.alpha + ((angle * weights[1]) >> 15)
            self.alpha = signed(self.alpha + ((angle * weights[0]) >> 15), 32)
        phase = signed(phase, 32)
        sums[0] += 1
        sums[1] += time
        sums[2] += time * time
        sums[3] += phase
        sums[4] += time * phase

    def quotient(self):
        """Slope in 2^-8 NCO LSB, or None with fewer than two updates in every source."""
        parts = []
        for count, total_t, total_tt, total_p, total_tp in self.sums:
            parts.append((count * total_tp - total_t * total_p,
                          count * total_tt - total_t * total_t, max(count, 1)))
        numerator = parts[0][0] * parts[1][2] + parts[1][0] * parts[0][2]
        denominator = parts[0][1] * parts[1][2] + parts[1][1] * parts[0][2]
        if denominator <= 0:
            return None
        magnitude = (abs(numerator) << FIT_QUOTIENT_SHIFT) // denominator
        magnitude = min(magnitude, FIT_QUOTIENT_MAX)
        return -magnitude if numerator < 0 else magnitude

    def ppm(self, scale=SCALE_DEFAULT):
        quotient = self.quotient()
        if quotient is None:
            return None
        value = (((self.reference << 8) + quotient) * scale) >> FIT_PPM_SHIFT
        return max(min(value, (1 << 31) - 1), -(1 << 31))


# ----------------------------------------------------------------------------
# Frame model of the phase detectors, float
# ----------------------------------------------------------------------------

PROJECTION_LAG = (68 + 7) * 8
LOAD_LAG = 22 * 8
ANGLE_LAG = 19 * 8
STS_LAG = (96 + 5) * 8
FIT_LOAD_LAG = 92 * 8
SFD_EXAMPLE = [-1, 0, -1, 1, 0, 1, -1, -1]


class _Nco:
    def __init__(self):
        self.loads = [(0.0, 0)]

    def load(self, sample, word):
        self.loads.append((sample, signed(word, 24)))

    def phase(self, sample):
        total = 0.0
        for index, (start, word) in enumerate(self.loads):
            stop = self.loads[index + 1][0] if index + 1 < len(self.loads) else math.inf
            if sample <= start:
                break
            total += word * (min(sample, stop) - start)
        return total / NCO_MOD


def coarse_error_float(symbol, count, ppm, snr_db, rng):
    """Error in ppm of the float coarse word from count DIFF products of windows at snr_db."""
    frequency = ppm * 1e-6 * CARRIER_RATIO
    sigma = math.sqrt(10 ** (-snr_db / 10) / 2)
    channel = rng.uniform(0.0, 1.0)
    windows = [cmath.exp(2j * math.pi * (frequency * (u + 0.5) * symbol + channel))
               + complex(rng.gauss(0.0, sigma), rng.gauss(0.0, sigma)) for u in range(count + 1)]
    diff = sum(windows[u + 1] * windows[u].conjugate() for u in range(count))
    return cmath.phase(diff) / (2 * math.pi) / symbol / (CARRIER_RATIO * 1e-6) - ppm


def frame_float(symbol, ppm, snr_db, rng, psr=64, sts_segments=0, detect=10, sfd=SFD_EXAMPLE,
                bound=False, coarse_error=None):
    """One frame of windows, template, loop, NCO and fit; returns errors in ppm.

    Windows carry the carrier phase at their centre and complex noise at snr_db per symbol. The
    NCO runs the loop's words from their load time, and the fit takes the NCO phase
    FIT_LAG_CYCLES before each angle. The result holds the errors of the fit, of F at the frame
    end, of F after the fit load that follows the SFD, and of F at the last preamble block.
    With bound set, the coarse word is the true word and the template starts at the detection,
    which no rule of the unit can do better than. With coarse_error set, the coarse word is that
    many ppm from the true word instead of the estimate.
    """
    size = MODES[symbol][2]
    count = coarse_symbols(symbol)
    frequency = ppm * 1e-6 * CARRIER_RATIO
    sigma = math.sqrt(10 ** (-snr_db / 10) / 2)
    nco = _Nco()
    channel = rng.uniform(0.0, 1.0)

    def window(low, high, polarity, phase0):
        centre = 0.5 * (low + high)
        turns = frequency * centre - nco.phase(centre) + phase0
        noise = complex(rng.gauss(0.0, sigma), rng.gauss(0.0, sigma))
        return polarity * cmath.exp(2j * math.pi * turns) + noise

    # coarse word from K DIFF products
    previous = window(detect * symbol, (detect + 1) * symbol, 1, channel)
    diff = 0
    for u in range(detect + 1, detect + 1 + count):
        current = window(u * symbol, (u + 1) * symbol, 1, channel)
        diff += current * previous.conjugate()
        previous = current
    load = (detect + 1 + count) * symbol + PROJECTION_LAG + LOAD_LAG
    coarse = round(cmath.phase(diff) / (2 * math.pi) * NCO_MOD / symbol) % NCO_MOD
    if coarse_error is not None:
        coarse = word_for_ppm(ppm + coarse_error)
    if bound:
        load = detect * symbol
        coarse = word_for_ppm(ppm)
    nco.load(load, coarse)
    loop = Loop(coarse, wide=MODES[symbol][4])
    fit_points = []
    first = [None]

    def take(source, sample, turns):
        if first[0] is None:
            first[0] = sample
        theta = nco.phase(sample - 8 * FIT_LAG_CYCLES)
        fit_points.append((source, (sample - first[0]) / 8.0, theta + turns))

    # template from the first window after the settling time
    polarities = [1] * psr + list(sfd)
    u = detect + 1 + count
    while (u + 1) * symbol + PROJECTION_LAG - 32 < load + 640:
        u += 1
    if bound:
        u = detect + 1
    template = window(u * symbol, (u + 1) * symbol, polarities[u], channel)
    count = 1
    projections = 0
    alpha = 0.0
    block = []
    counts = []
    magnitude = 0.0
    preamble_end = None
    for u in range(u + 1, len(polarities)):
        if u == psr:
            preamble_end = ppm_float(loop.frequency) - ppm
        value = window(u * symbol, (u + 1) * symbol, polarities[u], channel)
        projection = template.conjugate() * value
        projections += 1
        counts.append(min(projections, FIT_TEMPLATE_MAX))
        if count < FIT_TEMPLATE_MAX and u <= psr:
            template += value
            count += 1
        block.append(-projection if projection.real < 0 else projection)
        if len(block) < size:
            continue
        total = sum(block)
        block = []
        end = (u + 1) * symbol + PROJECTION_LAG
        if magnitude and 4 * abs(total) < magnitude:
            counts = []
            continue
        magnitude = abs(total) if magnitude == 0 else magnitude + (abs(total) - magnitude) / 8
        turns = cmath.phase(total) / (2 * math.pi)
        weights = [1.0 / (n + 1) if n < FIT_TEMPLATE_MAX else 0.0 for n in counts]
        counts = []
        inner = sum(sum(weights[:k]) for k in range(size)) / size
        take(SOURCE_BLOCK, end + ANGLE_LAG, turns + alpha + turns * inner)
        alpha += turns * sum(weights)
        nco.load(end + LOAD_LAG, loop.update(int(round(turns * 65536)), MODES[symbol][1]))

    def load_fit(sample):
        slope = fit_slope_float(fit_points)
        if slope is not None:
            word = round(slope / 8 * NCO_MOD) % NCO_MOD
            loop.integral = signed(word - coarse, 26)
            loop.frequency = word
            loop.word = word
            nco.load(sample, word)

    # fit load after the preamble finish
    rmarker = len(polarities) * symbol
    load_fit(rmarker + PROJECTION_LAG + FIT_LOAD_LAG)
    sfd_end = ppm_float(loop.frequency) - ppm

    # STS partial sums, relative to the first one
    channel_sts = rng.uniform(0.0, 1.0)
    reference = None
    for segment in range(sts_segments):
        base = rmarker + 512 + segment * 33280
        for k in range(32):
            low = base + 1024 * k
            value = window(low, low + 1024, 1, channel_sts)
            turns = cmath.phase(value) / (2 * math.pi)
            reference = turns if reference is None else reference
            end = low + 1024 + STS_LAG
            take(SOURCE_STS, end + ANGLE_LAG, (turns - reference + 0.5) % 1.0 - 0.5)
            word = loop.sts(int(value.real * 2 ** 20), int(value.imag * 2 ** 20))
            nco.load(end + LOAD_LAG, word)

    slope = fit_slope_float(fit_points)
    fit_ppm = slope / 8 / (CARRIER_RATIO * 1e-6) if slope is not None else ppm_float(loop.frequency)
    if sts_segments:
        load_fit(rmarker + 33280 * sts_segments + STS_LAG + FIT_LOAD_LAG)
    return (fit_ppm - ppm, ppm_float(loop.frequency) - ppm, sfd_end,
            preamble_end if preamble_end is not None else ppm_float(loop.frequency) - ppm)
