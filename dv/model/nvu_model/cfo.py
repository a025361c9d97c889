# ============================================================================
# cfo.py : offset tracker reference model, bit-exact and float
# ============================================================================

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
COARSE_SYMBOLS = 4
SLIP_MIN_CYCLES = 256
ONE_SAMPLE = 1 << 27
HALF_SAMPLE = 1 << 26
SLIP_MARGIN = 8
TEMPLATE_SYMBOLS = 64
NCO_MOD = 1 << 24
MEAN_MAX = (1 << 15) - 1

CORDIC_STEPS = 16
CORDIC_ANGLES = [round((1 << 20) * math.atan(2.0 ** -i) / (2 * math.pi))
                 for i in range(CORDIC_STEPS)]

# Per symbol length: RS, RB, projections per block B
MODES = {
    62: (270600, 33825, 8),
    124: (135300, 33825, 4),
    254: (66052, 33026, 2),
    508: (33026, 33026, 1),
}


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

def coarse_word(word, diff_i, diff_q, symbol):
    """Wc from the sum of the first four DIFF projections."""
    rs = MODES[symbol][0]
    angle = cordic_angle(diff_i, diff_q)
    return (word + ((angle * rs) >> 16)) % NCO_MOD


def coarse_word_float(word, diff, symbol):
    return word + angle_float(diff.real, diff.imag) / 65536.0 * NCO_MOD / symbol


def round_shift(value, shift):
    """Shift that rounds half up, formed on 21 bits."""
    if shift == 0:
        return value
    return signed(value + (1 << (shift - 1)), 21) >> shift


class Loop:
    """Second-order loop of the fine phase detectors, from one coarse word."""

    def __init__(self, coarse, kp=KP_DEFAULT, ki=KI_DEFAULT):
        self.coarse = coarse
        self.kp = kp
        self.ki = ki
        self.integral = 0
        self.updates = 0
        self.frequency = coarse
        self.word = coarse
        self.mean_magnitude = 0
        self.sts_reference = None

    def update(self, angle, norm):
        gear = min(self.updates >> 3, 2)
        shift_p = self.kp - 2 + gear
        shift_i = self.ki - 4 + 2 * gear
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


def residual_span(smallest, largest):
    return min(255, (largest - smallest + 8) >> 4)


def residual_rmarker(delayed):
    return (delayed + 8) >> 4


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
