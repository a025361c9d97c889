# ============================================================================
# cir.py : bit-exact CIR accumulation and despreading
# ============================================================================

import math

import numpy as np

CIR_W = 24
CIR_MAX = (1 << (CIR_W - 1)) - 1
CIR_MIN = -(1 << (CIR_W - 1))
COUNT_MAX = 8191
SLIP_MIN_CYC = 256
TAPS = 512
REPEAT = 0
SKIP = 1


# ----------------------------------------------------------------------------
# Mode dimensions
# ----------------------------------------------------------------------------

def dimensions(prf, code_len):
    """(L, Lc, N, S) from cfg_prf and cfg_code_len."""
    spread = 2 if prf else 4
    length = 127 if code_len else 31
    symbol = spread * length
    return spread, length, symbol, symbol * 8 // math.gcd(symbol, 8)


def code_elements(words, length):
    """host_code vector to ternary elements; 2'b10 acts as 0."""
    values = {0: 0, 1: 1, 2: 0, 3: -1}
    return [values[(words >> (2 * i)) & 3] for i in range(length)]


# ----------------------------------------------------------------------------
# Despreading
# ----------------------------------------------------------------------------

def despread(entries, code, spread, symbol, shift):
    """entries: S x 2 exact sums. Returns (taps N x 2, saturated)."""
    entries = np.asarray(entries, dtype=object)
    copies = len(entries) // symbol
    folded = [[sum(entries[m + j * symbol][part] for j in range(copies))
               for part in range(2)] for m in range(symbol)]
    taps = []
    saturated = False
    for k in range(symbol):
        tap = []
        for part in range(2):
            h = 0
            for i, c in enumerate(code):
                if c:
                    h += c * folded[(k + i * spread) % symbol][part]
            y = (h + (1 << shift >> 1)) >> shift if shift else h
            if y > CIR_MAX or y < CIR_MIN:
                saturated = True
                y = min(max(y, CIR_MIN), CIR_MAX)
            tap.append(y)
        taps.append(tap)
    return taps, saturated


# ----------------------------------------------------------------------------
# Accumulation
# ----------------------------------------------------------------------------

class Accumulation:
    """One accumulation from an accepted start to its stop.

    feed() takes one valid input cycle at a time, with the commands of that
    cycle, and records the cycles at which the symbol counts change.
    """

    def __init__(self, prf, code_len, acc_time, start_tag):
        self.spread, self.length, self.symbol, self.period = dimensions(prf, code_len)
        self.n0 = acc_time
        if acc_time < 8 * start_tag:
            self.n0 = None
        self.entries = [[0, 0] for _ in range(self.period)]
        self.started = False
        self.position = -1
        self.symbol_number = -1
        self.target_accumulate = True
        self.stopping = False
        self.stopped = False
        self.current_accumulates = False
        self.accumulated = 0
        self.skipped = 0
        self.count_events = []
        self.defer_pulses = []
        self.last_slip = None
        self.deferred = None
        self.applied_slips = []
        self.symbol_starts = []
        self.samples = 0

    # Slip command of one valid input cycle; returns (lane, direction) or None
    def _slip(self, cycle, command):
        due = None
        if self.deferred is not None and cycle >= self.deferred[2]:
            due = self.deferred[:2]
            self.deferred = None
        if command is not None:
            if self.deferred is not None or due is not None:
                self.defer_pulses.append(cycle + 2)
                if due is None:
                    return None
            elif self.last_slip is not None and cycle - self.last_slip < SLIP_MIN_CYC:
                self.defer_pulses.append(cycle + 2)
                self.deferred = (command[0], command[1], self.last_slip + SLIP_MIN_CYC)
                return None
            else:
                return command
        return due

    def feed(self, cycle, tag, lanes_i, lanes_q, slip, freeze, resume, confirm):
        """slip: None or (lane, direction)."""
        if self.stopped:
            return

        # a start after its first sample begins with lane 0 of this cycle
        if self.n0 is None:
            self.n0 = 8 * tag

        # target state after the commands of this cycle
        if resume:
            self.target_accumulate = True
        if freeze:
            self.target_accumulate = False
        if confirm and not self.stopping:
            self.stopping = True
            if not self.current_accumulates or not self.started:
                self.stopped = True
                return

        first = 8 * tag
        if not self.started and self.n0 > first + 7:
            self._slip(cycle, None)
            return

        applied = self._slip(cycle, slip) if self.started or self.n0 <= first + 7 else None
        if applied is not None:
            self.last_slip = cycle

        for lane in range(8):
            n = first + lane
            if not self.started:
                if n < self.n0:
                    continue
                self.started = True
                position = 0
                if applied is not None and applied[0] <= lane:
                    self.applied_slips.append((cycle, applied[0], applied[1], None))
            else:
                position = self.position + 1
                if applied is not None and applied[0] == lane:
                    position += -1 if applied[1] == REPEAT else 1
                    self.applied_slips.append((cycle, lane, applied[1], position))

            number = position // self.symbol
            if n == self.n0 or number > self.symbol_number:
                if self.stopping:
                    self.stopped = True
                    return
                self.current_accumulates = self.target_accumulate
                if self.current_accumulates:
                    self.accumulated = min(self.accumulated + 1, COUNT_MAX)
                else:
                    self.skipped = min(self.skipped + 1, COUNT_MAX)
                self.count_events.append((cycle + 2, self.accumulated, self.skipped))
                self.symbol_starts.append((cycle, number, self.current_accumulates))
            self.symbol_number = number
            self.position = position

            if self.current_accumulates:
                entry = self.entries[position % self.period]
                entry[0] += lanes_i[lane]
                entry[1] += lanes_q[lane]
                self.samples += 1

    def result(self):
        largest = max((max(abs(a), abs(b)) for a, b in self.entries), default=0)
        if largest > CIR_MAX + 1:
            raise ValueError("accumulation beyond 24 bits, exact sums no longer apply")
        return self.entries


# ----------------------------------------------------------------------------
# Received stream
# ----------------------------------------------------------------------------

def accumulate_stream(samples_i, samples_q, first_tag, start, count, prf, code_len, slips=()):
    """Accumulation of count symbols from sample start of a received stream.

    The stream holds lane 0 of the cycle tagged first_tag at index 0. slips
    lists (index, direction) of the first sample of every slip, at lane 0 of
    its cycle. The confirmation comes one cycle after the last symbol starts,
    so that symbol is completed and no later one enters. Returns the
    Accumulation.
    """
    acc = Accumulation(prf, code_len, 8 * first_tag + start, first_tag)
    commands = {index // 8: (index % 8, direction) for index, direction in slips}

    # first sample of the last symbol
    steps = {index: -1 if direction == REPEAT else 1 for index, direction in slips}
    position = 0
    index = start
    while position < (count - 1) * acc.symbol:
        index += 1
        position += 1 + steps.get(index, 0)
    confirm_cycle = index // 8 + 1

    for cycle in range(len(samples_i) // 8):
        lanes = slice(8 * cycle, 8 * cycle + 8)
        acc.feed(cycle, first_tag + cycle, samples_i[lanes], samples_q[lanes],
                 commands.get(cycle), False, False, cycle == confirm_cycle)
        if acc.stopped:
            break
    return acc
