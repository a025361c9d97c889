# ============================================================================
# seq.py : sequencer timing model, schedules, timestamps and timeouts
# ============================================================================

# ----------------------------------------------------------------------------
# Time base
# ----------------------------------------------------------------------------

TIME_BITS = 40
TIME_MOD = 1 << TIME_BITS
TIME_HALF = 1 << (TIME_BITS - 1)
UNITS_PER_SAMPLE = 128
UNITS_PER_CYCLE = 1024
LANES = 8

# ----------------------------------------------------------------------------
# Sequencer timing, cycles
# ----------------------------------------------------------------------------

ABORT_BOUND = 8
TX_LAT = 2
TX_IMM_CYC = 16
TX_SETUP_CYC = 16
RX_IMM_CYC = 4
RX_SETUP_CYC = 4


def wrap(value):
    return value % TIME_MOD


def before(a, b):
    """True when time a is before time b."""
    return 1 <= (b - a) % TIME_MOD <= TIME_HALF - 1


def signed_difference(a, b):
    """a - b as a signed distance, for times less than 2^39 apart."""
    diff = (a - b) % TIME_MOD
    return diff - TIME_MOD if diff >= TIME_HALF else diff


def cycle_time(cycle):
    """System time of a cycle counted from the end of reset."""
    return wrap(cycle * UNITS_PER_CYCLE)


def is_late(start, write_time, setup_cycles):
    """A start less than setup_cycles after the CTRL write, or before it."""
    diff = (start - write_time) % TIME_MOD
    if diff == TIME_HALF:
        raise ValueError("start exactly 2^39 after the write is neither before nor after it")
    return diff < setup_cycles * UNITS_PER_CYCLE or diff > TIME_HALF


# ----------------------------------------------------------------------------
# Transmit
# ----------------------------------------------------------------------------

def tx_schedule(shr_samples, write_time, delayed, dx_time=0, ant_tx=0):
    """First preamble sample, RMARKER, TX timestamp and late flag of a TX.

    shr_samples is (PSR + S) x N, write_time the time of the CTRL write cycle.
    """
    shr_units = shr_samples * UNITS_PER_SAMPLE
    if delayed:
        assert dx_time % UNITS_PER_SAMPLE == 0
        rmarker = wrap(dx_time)
        first = wrap(rmarker - shr_units)
        late = is_late(first, write_time, TX_SETUP_CYC)
    else:
        first = wrap(write_time + TX_IMM_CYC * UNITS_PER_CYCLE)
        rmarker = wrap(first + shr_units)
        late = False
    return {
        "first": first,
        "rmarker": rmarker,
        "tx_ts": tx_timestamp(rmarker, ant_tx),
        "late": late,
    }


def tx_timestamp(rmarker, ant_tx):
    return wrap(rmarker + ant_tx)


def sample_place(time):
    """Cycle time and lane of a sample time."""
    return wrap(time - time % UNITS_PER_CYCLE), (time // UNITS_PER_SAMPLE) % LANES


# ----------------------------------------------------------------------------
# Receive
# ----------------------------------------------------------------------------

def rx_schedule(write_time, delayed, dx_time=0):
    """Time of the first ADC sample used and late flag of an RX."""
    if delayed:
        first = wrap(dx_time)
        return {"first": first, "late": is_late(first, write_time, RX_SETUP_CYC)}
    return {"first": wrap(write_time + RX_IMM_CYC * UNITS_PER_CYCLE), "late": False}


def timeout(hunt_cycle, pto, fto):
    """Event and expiry cycle of a reception that never detects a preamble.

    Both timers count cycles from the first hunting cycle, and FTO wins when
    both expire together. None when both are disabled.
    """
    running = [(count, name) for count, name in ((pto, "PTO"), (fto, "FTO")) if count]
    if not running:
        return None
    count = min(c for c, _ in running)
    name = "FTO" if fto == count else "PTO"
    return name, hunt_cycle + count


# ----------------------------------------------------------------------------
# Auto re-arm
# ----------------------------------------------------------------------------

REARM_COPY_AFTER_EXPIRY = 1     # first REARM cycle, with the copy and the event
REARM_HUNT_AFTER_COPY = 3       # when the CIR is already idle


def rearm_copy_cycle(hunt_cycle, pto):
    return hunt_cycle + pto + REARM_COPY_AFTER_EXPIRY


def rearm_next_hunt(copy_cycle):
    return copy_cycle + REARM_HUNT_AFTER_COPY


def rearm_uses_commit(commit_cycle, copy_cycle):
    """A COMMIT reaches a re-arm only when it completes before the copy cycle."""
    return commit_cycle < copy_cycle


def rearm_copies(hunt_cycle, commits, pto_values, count):
    """Copy cycles of successive re-arms on noise.

    commits maps a COMMIT cycle to the PTO it commits, pto_values[0] is the
    PTO active at the first hunt.
    """
    active = pto_values[0]
    committed = active
    pending = sorted(commits.items())
    copies = []
    for _ in range(count):
        copy = rearm_copy_cycle(hunt_cycle, active)
        while pending and rearm_uses_commit(pending[0][0], copy):
            committed = pending.pop(0)[1]
        copies.append(copy)
        active = committed
        hunt_cycle = rearm_next_hunt(copy)
    return copies


# ----------------------------------------------------------------------------
# Receive timestamps and STS agreement
# ----------------------------------------------------------------------------

INDEX_UNITS_PER_TAP = 1024
INDEX_REGISTER_MAX = 65535
OFFSET_BITS = 21
MARGIN_STEP = 64


def signed_bits(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def arrival_offset(index, drift, peak_tap):
    """E: first path plus drift term less PEAK_TAP, 1/1024 sample, 21-bit two's complement."""
    return signed_bits(index + drift - INDEX_UNITS_PER_TAP * peak_tap, OFFSET_BITS)


def round_to_unit(offset):
    """The single rounding, half up, from 1/1024 sample to the time unit."""
    return (offset + 4) >> 3


def rx_timestamp(rmarker, index, drift, peak_tap, ant_rx):
    """RX_TS or STS_TS from the wide first path and its drift term."""
    return wrap(rmarker + round_to_unit(arrival_offset(index, drift, peak_tap)) - ant_rx)


def index_register(index):
    """FP_INDEX or STS_FP_INDEX: tap x 128 + fraction, rounded half up from the wide index."""
    return min(INDEX_REGISTER_MAX, (index + 4) >> 3)


def sts_agreement(fp_index, drift_rx, sts_index, drift_sts, peak_tap, trusted, margin,
                  segments=1):
    """(seq_sts_valid, seq_attack, D) of a frame; both flags low without STS."""
    difference = (arrival_offset(sts_index, drift_sts, peak_tap)
                  - arrival_offset(fp_index, drift_rx, peak_tap))
    if not segments:
        return False, False, difference
    valid = bool(trusted) and abs(difference) <= MARGIN_STEP * margin
    return valid, not valid, difference


def rx_results(rmarker, peak_tap, ant_rx, fp_index, drift_rx, sts_index=0, drift_sts=0,
               trusted=False, margin=0, segments=0):
    """Timestamps, index registers and STS verdicts of one received frame."""
    valid, attack, difference = sts_agreement(fp_index, drift_rx, sts_index, drift_sts, peak_tap,
                                              trusted, margin, segments)
    return {"rx_ts": rx_timestamp(rmarker, fp_index, drift_rx, peak_tap, ant_rx),
            "sts_ts": rx_timestamp(rmarker, sts_index, drift_sts, peak_tap, ant_rx),
            "fp_index": index_register(fp_index), "sts_fp_index": index_register(sts_index),
            "sts_valid": valid, "attack": attack, "difference": difference}
