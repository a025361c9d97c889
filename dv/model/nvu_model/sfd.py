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
DIFF_LO = 12
DIFF_HI = 19
EXAMPLE_SFD8 = 0x0000F473
EXAMPLE_SFD16 = 0xD3C5C74F
TARGET_SFD_CFG = 0x60000040


def config_fields(word):
    """END, TERN, ERRS, ARM and SOFT of SFD_CFG, zero fields selecting the defaults."""
    end = word & 0xFF or END_DEFAULT
    tern = (word >> 8) & 0xFF or TERN_DEFAULT
    errs = (word >> 16) & 0xF
    arm = (word >> 20) & 0xF or ARM_DEFAULT
    soft = (word >> 24) & 0xFF
    return end, tern, errs, arm, soft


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


def confirm_match(element, value, ternary, soft):
    """The last SFD symbol against its element under either rule."""
    if not soft or element == 0:
        return ternary == element
    return value > 0 if element > 0 else value < 0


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

    def __init__(self, table, count, config, previous):
        self.elements = table_elements(table, count)
        self.count = count
        self.end, self.tern, self.errs, self.arm, self.soft = config_fields(config)
        self.template = list(previous)
        self.diff = True
        self.taps = 1
        self.energy = sum(abs(v) ** 2 for v in previous)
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
        """Commit test of symbol c. The soft rule takes only template projections, so the
        FIRST window, which is projected onto the previous window, never enters its sum."""
        if c < self.count - 2 or self.first_end is None:
            return False
        first = c - self.count + 2
        elements = self.elements[:-1]
        if self.soft:
            return first >= 1 and soft_match(self.values[first:c + 1], elements, self.soft,
                                              energy)
        return hard_match(self.decisions[first:c + 1], elements, self.errs)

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

        # template update chosen by the state of the previous decision
        if u == 0:
            self.template = list(window)
            self.diff = False
            self.taps = 1
            self.energy = sum(abs(v) ** 2 for v in window)
        elif not self.frozen and self.taps < TEMPLATE_MAX:
            self.template = [t + w for t, w in zip(self.template, window)]
            self.energy = energy + 2 * projection_re + sum(abs(v) ** 2 for v in window)
            self.taps = n + 1

        # confirm on the symbol after the commit
        if self.committed is not None:
            last = self.elements[-1]
            match = confirm_match(last, value, ternary, self.soft)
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
