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
