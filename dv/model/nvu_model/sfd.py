# ============================================================================
# sfd.py : SFD decision reference model, bit-exact and float
# ============================================================================

import cmath
import math

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

END_DEFAULT = 128
TERN_DEFAULT = 128
ARM_DEFAULT = 8
TEMPLATE_MAX = 64
WINDOW_TAPS = 32
DIFF_LO = 14
DIFF_HI = 21
EXAMPLE_SFD8 = 0x0000F473
EXAMPLE_SFD16 = 0xD3C5C74F
TARGET_SFD_CFG = 0x60000040

# detection check and confirm guard, unsigned Q.8 where not stated
DET_FACTOR_DEFAULT = 131
DET_SYMS_DEFAULT = 7
DET_SYMS_MIN = 2
DET_SYMS_MAX = 64
SECOND_LOOK_MAX = 32
DET_SCALE = 256
DET_QUIET = 4
DET_GROUP = 4
DET_OTHERS = 30
RECENTRE_MAX = 1
CONF_FRAC = 32
PRE_FRAC = 64
ALIGN_GAP = 512
CENTRE_TAP = 16
VERDICT_CYC = 16
# drift lead of the first window
LEAD_SYMS = 7
LEAD_FIX = 192
LEAD_CUT = 8
LEAD_SHIFT = 23
LEAD_MAX = 7
DECISION_CYC = 8
MODE_CYC = 3


def config_fields(word):
    """END, TERN, ERRS, ARM and SOFT of SFD_CFG, zero fields selecting the defaults."""
    end = word & 0xFF or END_DEFAULT
    tern = (word >> 8) & 0xFF or TERN_DEFAULT
    errs = (word >> 16) & 0xF
    arm = (word >> 20) & 0xF or ARM_DEFAULT
    soft = (word >> 24) & 0xFF
    return end, tern, errs, arm, soft


def det_fields(word):
    """FACTOR (Q5.3) and SYMS of DET_CFG, zero fields selecting the defaults. SYMS acts as
    2 to 64, because one window leaves no scatter to measure the noise by."""
    factor = word & 0xFF or DET_FACTOR_DEFAULT
    syms = (word >> 8) & 0xFF or DET_SYMS_DEFAULT
    return factor, max(DET_SYMS_MIN, min(syms, DET_SYMS_MAX))


def untested_after_check(symbol):
    """Windows after the check window whose decisions come no later than the verdict.

    Window ends are floor or ceil of N/8 cycles apart, and a decision counts only in a cycle
    after sfd_check_pass, so at N = 62 the next window is never tested.
    """
    if symbol is None:
        return 0
    count = 0
    while -(-(count + 1) * symbol // 8) + DECISION_CYC <= VERDICT_CYC:
        count += 1
    return count


def power(value):
    """|v|^2 from the parts, exact for integer taps and never truncated for float ones."""
    return value.real * value.real + value.imag * value.imag


def second_look_count(symbols, symbol):
    """Template count at the second look: the first window whose update mode is chosen
    VERDICT_CYC or more cycles after the end of the first-look window, and n at least 2D."""
    later = 1
    while symbol is not None and later * symbol // 8 + MODE_CYC < VERDICT_CYC:
        later += 1
    return max(2 * symbols, symbols + later)


def quiet_group(powers):
    """G, the power of the weakest of the aligned groups of DET_GROUP taps."""
    return min(sum(powers[t:t + DET_GROUP]) for t in range(0, len(powers), DET_GROUP))


def check_template(template, energy, windows, count, factor, spread):
    """Verdict of the detection check on T, E and Q after the check window of count n.

    A path is found when the strongest adjacent pair S stands above either noise figure, the
    scatter of the windows, 256 (n - 1) S >= F V with V = n Q - E, or the other 30 taps,
    240 S >= F (E - S), and the weakest aligned group of four taps G holds no more than a
    quarter of it, 4 G <= S. The scatter leaves out every steady path but takes every change
    between windows, the other taps the reverse. Returns ("pass" |
    "restart" | "abandon", t_p). The caller turns a restart at the re-centre limit into an
    abandon.
    """
    powers = [power(t) for t in template]
    sums = [powers[t] + powers[t + 1] for t in range(len(powers) - 1)]
    pair = max(sums)
    lower = sums.index(pair)
    peak = lower + 1 if powers[lower + 1] > powers[lower] else lower
    quiet = quiet_group(powers)
    scatter = count * windows - energy
    above_scatter = DET_SCALE * (count - 1) * pair >= factor * scatter
    above_others = 8 * DET_OTHERS * pair >= factor * (energy - pair)
    if pair == 0 or DET_QUIET * quiet > pair or not (above_scatter or above_others):
        return "abandon", peak
    if CENTRE_TAP - spread // 2 <= peak <= CENTRE_TAP + spread + spread // 2:
        return "pass", peak
    return "restart", peak


def window_lead(rate, acq_m, symbol):
    """Whole samples that the first window is moved by: the drift of cfo_rate (2^-27 sample
    per cycle) over (M + 7) N / 16 + 12 cycles, rounded and limited to +-7."""
    span = (acq_m + LEAD_SYMS) * symbol + LEAD_FIX
    lead = ((rate >> LEAD_CUT) * span + (1 << (LEAD_SHIFT - 1))) >> LEAD_SHIFT
    return max(-LEAD_MAX, min(LEAD_MAX, lead))


def table_elements(word, count):
    """SFD_TABLE word to ternary elements; 2'b10 acts as 0."""
    values = {0: 0, 1: 1, 2: 0, 3: -1}
    return [values[(word >> (2 * j)) & 3] for j in range(count)]


def projection(template, window, diff=False):
    """P_u of a window onto T. A DIFF projection, onto the previous window alone, takes
    only taps DIFF_LO to DIFF_HI."""
    taps = range(DIFF_LO, DIFF_HI + 1) if diff else range(len(window))
    return sum((template[t].conjugate() * window[t] for t in taps), 0j)


# ----------------------------------------------------------------------------
# Decision rules
# ----------------------------------------------------------------------------

def decision(n, projection_re, energy, tern):
    """Ternary decision d_u from n, Re(P_u) and E before the update."""
    z = 256 * n * projection_re
    threshold = tern * energy
    return 1 if z > threshold else -1 if z < -threshold else 0


def hard_match(decisions, elements, errs):
    """Mismatch count of the first S-1 decisions against the table passes."""
    wrong = sum(1 for d, s in zip(decisions, elements) if d != s)
    return wrong <= errs


def soft_sum(values, elements):
    """Y_c from the soft values y of the first S-1 SFD symbols."""
    total = 0
    for y, s in zip(values, elements):
        total += s * y if s else -abs(y)
    return total


def soft_match(values, elements, soft, energy):
    """256 Y_c >= SOFT x K x E."""
    nonzero = sum(1 for s in elements if s)
    return 256 * soft_sum(values, elements) >= soft * nonzero * energy


def last_nonzero(elements):
    """h, the highest j with s_j other than 0, or None for a table of zeros."""
    return max((j for j, e in enumerate(elements) if e), default=None)


def confirm_guard(element, value, preamble, energy, sums):
    """The four soft confirm tests: s_h y_h and the preamble symbol before the SFD against
    the energy, and Y_c against Y_(c-1) and Y_(c+1)."""
    before, at, after = sums
    return (256 * element * value >= CONF_FRAC * energy
            and 256 * preamble >= PRE_FRAC * energy
            and 256 * (at - before) >= ALIGN_GAP * energy
            and 256 * (at - after) >= ALIGN_GAP * energy)


# ----------------------------------------------------------------------------
# SFD table rules for the host
# ----------------------------------------------------------------------------

def clean_value(elements, k, sign=1):
    """Soft value in units of E of symbol k of a clean stream, k = 0 the first SFD symbol."""
    if k < 0:
        return sign
    return sign * elements[k] if k < len(elements) else 0


def clean_sum(elements, d, sign=1):
    """Yc(d): the sum of section 7.1 on the clean stream, d symbols late."""
    return soft_sum([clean_value(elements, d + j, sign) for j in range(len(elements) - 1)],
                    elements[:-1])


def table_faults(elements, soft):
    """Rules of the table that the host must follow, each broken one by name."""
    count = len(elements)
    faults = []
    if all(e == 1 for e in elements[:-1]):
        faults.append("no element other than +1 among the first S-1")
    if all(e == 0 for e in elements):
        faults.append("no nonzero element")
        return faults
    if soft:
        at = clean_sum(elements, 0)
        if at - clean_sum(elements, -1) < 2 * ALIGN_GAP // 256 or \
                at - clean_sum(elements, 1) < 2 * ALIGN_GAP // 256:
            faults.append("alignment gap below twice NVU_SFD_ALIGN_GAP")
        h = last_nonzero(elements)
        nonzero = sum(1 for e in elements[:-1] if e)
        for d in range(-count - 2, count + 3):
            if d and 256 * clean_sum(elements, d, -1) >= soft * nonzero \
                    and clean_value(elements, d + h, -1) * elements[h] > 0:
                faults.append(f"inverted alignment {d:+d} confirms")
    return faults


# ----------------------------------------------------------------------------
# RMARKER and slips
# ----------------------------------------------------------------------------

SAMPLE_MOD = 1 << 33


def sample_offset(a, b, modulus=SAMPLE_MOD):
    """a - b in whole samples, signed, for sample times modulo 2^33."""
    value = (a - b) % modulus
    return value - modulus if value >= modulus // 2 else value


def marker_after_slip(marker, skip, sample, step, modulus=SAMPLE_MOD):
    """sfd_rmarker in whole samples and sfd_rmarker_skip after one slip.

    A slip whose first sample lies at or before the RMARKER moves it by step
    (+1 REPEAT, -1 SKIP). The flag is set when a SKIP hits the RMARKER's own
    sample, which then lies one sample after the moved marker. A later slip
    leaves both as they are.
    """
    if sample_offset(sample, marker, modulus) > 0:
        return marker, skip
    return (marker + step) % modulus, step < 0 and sample % modulus == marker % modulus


def slip_boundary(marker, skip, modulus=SAMPLE_MOD):
    """B = sfd_rmarker[39:7] + sfd_rmarker_skip, the last sample of the RMARKER side."""
    return (marker + int(bool(skip))) % modulus


def slip_inside(sample, marker, skip, modulus=SAMPLE_MOD):
    """A slip with first sample s <= B lies inside the RMARKER, every later one after it."""
    return sample_offset(sample, slip_boundary(marker, skip, modulus), modulus) <= 0


# ----------------------------------------------------------------------------
# Symbol-level tracker
# ----------------------------------------------------------------------------

class Tracker:
    """Template, decisions, preamble end, commit and confirm, one window per step.

    Windows are lists of 32 complex taps, integers for the bit-exact model and
    floats for the float one; the comparisons are the same in both. Symbol 0
    is the FIRST window, and the template before it holds the previous window
    as DIFF leaves it. The CIR accumulation is taken as started from the FIRST
    window on, which holds from the second window on in the design.
    """

    def __init__(self, table, count, config, previous, det=0, symbol=None, recentres=0):
        self.elements = table_elements(table, count)
        self.factor, self.check_symbols = det_fields(det)
        self.spread = None if symbol is None else (2 if symbol in (62, 254) else 4)
        self.untested = untested_after_check(symbol)
        self.recentres = recentres
        self.check = None
        self.looks = []
        self.look_at = self.check_symbols
        self.second_look = second_look_count(self.check_symbols, symbol)
        self.silent_first = False
        self.tested_from = None
        self.energies = []
        self.count = count
        self.end, self.tern, self.errs, self.arm, self.soft = config_fields(config)
        self.template = list(previous)
        self.diff = True
        self.taps = 1
        self.energy = sum(power(v) for v in previous)
        self.windows = self.energy
        self.first_end = next((j for j, e in enumerate(self.elements[:-1]) if e != 1), None)
        self.symbol = -1
        self.frozen = False
        self.open_end = None
        self.decisions = []
        self.values = []
        self.committed = None
        self.outcome = None
        self.events = []

    def matches(self, c, energy):
        """Commit test of symbol c. The soft rule needs the S-1 symbols of its sum and the
        one before them projected onto the template, so the FIRST window, which is
        projected onto the previous window, enters neither Y_c nor Y_(c-1)."""
        if c < self.count - 2 or self.first_end is None:
            return False
        first = c - self.count + 2
        if self.silent_first and first < 1:
            return False
        elements = self.elements[:-1]
        if self.soft:
            return first >= 2 and soft_match(self.values[first:c + 1], elements, self.soft,
                                              energy)
        return hard_match(self.decisions[first:c + 1], elements, self.errs)

    def soft_total(self, c):
        """Y_c over symbols c-S+2 to c."""
        first = c - self.count + 2
        return soft_sum(self.values[first:c + 1], self.elements[:-1])

    def confirms(self, u, ternary):
        """Verdict on the decision of the last SFD symbol u = u_s + S - 1. A table that ends
        in 0 also needs the decision 0 on that symbol."""
        start = self.committed
        h = last_nonzero(self.elements)
        if h is None or (h < self.count - 1 and ternary != 0):
            return False
        if not self.soft:
            return self.decisions[start + h] == self.elements[h]
        c = u - 1
        sums = (self.soft_total(c - 1), self.soft_total(c), self.soft_total(c + 1))
        return confirm_guard(self.elements[h], self.values[start + h], self.values[start - 1],
                             self.energies[c], sums)

    def tested(self, u):
        """Decisions count for the preamble end and the commit only after the check passed."""
        return self.tested_from is not None and u >= self.tested_from

    def project(self, window):
        """P_u of the next window onto the template as it stands."""
        return projection(self.template, window, self.diff)

    def step(self, window):
        """One window; returns None until the frame is confirmed or cancelled."""
        if self.outcome is not None:
            return self.outcome
        self.symbol += 1
        u = self.symbol
        n, energy = self.taps, self.energy
        projection_re = self.project(window).real
        value = n * projection_re
        ternary = decision(n, projection_re, energy, self.tern)
        self.decisions.append(ternary)
        self.values.append(value)
        self.energies.append(energy)

        # template update chosen by the state of the previous decision
        window_power = sum(power(v) for v in window)
        if u == 0:
            self.silent_first = n == 0
            self.template = list(window)
            self.diff = False
            self.taps = 1
            self.energy = window_power
            self.windows = window_power
        elif not self.frozen and self.taps < TEMPLATE_MAX:
            self.template = [t + w for t, w in zip(self.template, window)]
            self.energy = energy + 2 * projection_re + window_power
            self.windows += window_power
            self.taps = n + 1

        # detection check on the window that brings the count to SYMS, and a second look
        # on the one that brings it to 2 SYMS when no path was found
        if self.check is None and self.taps == self.look_at:
            verdict, peak = check_template(self.template, self.energy, self.windows, self.taps,
                                           self.factor,
                                           self.spread if self.spread is not None else 2)
            self.looks.append((u, verdict, peak))
            if verdict == "abandon" and len(self.looks) == 1 \
                    and self.check_symbols <= SECOND_LOOK_MAX:
                self.look_at = self.second_look
                self.events.append((u, "second look"))
                return None
            if verdict == "restart" and self.recentres >= RECENTRE_MAX:
                verdict = "abandon"
            self.check = (verdict, peak, u)
            self.events.append((u, verdict))
            if verdict != "pass":
                self.outcome = (verdict, peak)
                return self.outcome
            self.tested_from = u + 1 + self.untested
            return None
        if not self.tested(u):
            return None

        # confirm on the symbol after the commit
        if self.committed is not None:
            match = self.confirms(u, ternary)
            self.outcome = ("confirm" if match else "cancel", self.committed)
            self.events.append((u, self.outcome[0]))
            return self.outcome

        # preamble end
        if not self.frozen and u >= 1 and n >= self.arm and self.first_end is not None:
            if 256 * value < self.end * energy:
                self.open_end = u - self.first_end
                self.frozen = True
                self.events.append((u, "freeze"))

        # SFD match over the last S-1 symbols
        c = u
        if self.matches(c, energy):
            self.committed = c - self.count + 2
            self.events.append((u, "commit"))
            return None

        # A preamble end without a commit by its S-2 symbol was false. The template is
        # frozen on that symbol, so no new preamble end can fall on it.
        if self.open_end is not None and c == self.open_end + self.count - 2:
            self.frozen = False
            self.open_end = None
            self.events.append((u, "resume"))
        return None


# ----------------------------------------------------------------------------
# Float frames
# ----------------------------------------------------------------------------

def window_shape(fraction=0.0):
    """Noise-free correlator window of unit energy, peak on tap 16."""
    from . import pulse
    taps = [float(pulse.pulse(t - 16 - fraction)) for t in range(WINDOW_TAPS)]
    norm = math.sqrt(sum(v * v for v in taps))
    return [v / norm for v in taps]


def frame_float(rng, table, count, config, snr_db, preamble=48, sfd=True, tail=4,
                fraction=0.0, phase=0.0):
    """Outcome of one frame of windows at snr_db per symbol after the template starts.

    preamble windows of +1 follow the DIFF window, then the SFD (or more
    preamble when sfd is False), then tail windows of noise. Returns the
    tracker outcome, None when nothing was decided, and the tracker.
    """
    shape = window_shape(fraction)
    rotation = cmath.exp(1j * phase)
    sigma = math.sqrt(10 ** (-snr_db / 10) / 2)

    def window(polarity):
        return [polarity * rotation * v + complex(rng.gauss(0, sigma), rng.gauss(0, sigma))
                for v in shape]

    elements = table_elements(table, count)
    symbols = [1] * preamble + (elements if sfd else [1] * count) + [None] * tail
    tracker = Tracker(table, count, config, window(1))
    outcome = None
    for polarity in symbols:
        value = window(polarity) if polarity is not None else \
            [complex(rng.gauss(0, sigma), rng.gauss(0, sigma)) for _ in shape]
        outcome = tracker.step(value)
        if outcome is not None:
            break
    return outcome, tracker
