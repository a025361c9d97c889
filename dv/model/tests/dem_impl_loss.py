#!/usr/bin/env python3
# ============================================================================
# dem_impl_loss.py : PHR failure rate of the data receiver against a float rake
# ============================================================================
"""Usage: python3 dv/model/tests/dem_impl_loss.py [frames] [N ...] [--snr LOW HIGH STEP] [--soft]
                                                  [--early] [--contiguous]

Frames with a 20-octet payload at +40 and -40 ppm (half each) go through the channel and the
bit-exact front end with the NCO on the true offset. The SFD template is the sum of the correlator
windows from the accumulation start to the preamble-end symbol, on a grid that slips by the
centred rule, and the data receiver of the NVU-1 Demodulator Specification combines the PHR with
four fingers, either with the weights renewed from the template interpolated by the live residual
less the template mean (section 4.2) or with the fixed scan set, followed by the soft metrics and
the Viterbi decoder. The float rake of data.reference_link knows the channel. For each receiver
the script prints the PHR failure rate per SNR (peak sample power over complex noise power) and
the SNR of 10 % failures, interpolated on a log scale. With --soft the renewed receiver is also
run with its metrics unquantized into a float Viterbi decoder, and with --early with its first
renewed sets in force from the PHR start, and with --contiguous also with the fingers on the
strongest tap and its neighbours.
"""

import math
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import sfd_det_check as chain  # noqa: E402
from nvu_model import air, cfo, channel, check_data, coding, data, rx, sfd  # noqa: E402

AMPLITUDE = 16.0
PSR = 64
PAYLOAD = 20
FAIL_TARGET = 0.10
SOFT_MAX = 7
# template start in preamble symbols, the median of the detection study at N = 124 and 254
TEMPLATE_FIRST = {124: 22, 254: 15}
MODE_OF = {124: (air.PRF_LOW, 31), 254: (air.PRF_HIGH, 127)}


def soft_value(metric, level):
    k = max(level.bit_length() - 3, 0) if level > 0 else 0
    magnitude = min(abs(metric) >> k, SOFT_MAX)
    return magnitude if metric >= 0 else -magnitude


def frame_config(symbol, generator):
    prf, length = MODE_OF[symbol]
    code = rx.code_elements(chain.code_words(length), length)
    payload = [generator.randrange(256) for _ in range(PAYLOAD)]
    return {"prf": prf, "code": code, "psr": PSR, "sfd": sfd.table_elements(sfd.EXAMPLE_SFD8, 8),
            "sts_segments": 0, "rate": air.RATE_LOW, "payload": payload}


# ----------------------------------------------------------------------------
# Bit-exact receiver
# ----------------------------------------------------------------------------

def exact_frame(symbol, config, ppm, snr_db, generator, seed, renew=True, quantized=True,
                early=False, contiguous=False):
    """PHR CRC of one frame through the bit-exact data receiver. With quantized clear, the
    metrics go to a float Viterbi decoder unscaled, which isolates the loss of the soft
    values. With early set, the first renewed sets are taken as in force from the PHR start,
    which the specification does not do, to show what the scan set costs the first symbols.
    With contiguous set, the fingers are the strongest tap and its three strongest neighbours
    within two taps, also outside the specification."""
    spread = air.SPREAD[config["prf"]]
    length = len(config["code"])
    stream, _ = air.frame(config)
    places = air.layout(config)
    lead = 2 * symbol + generator.randrange(symbol)
    delay = generator.uniform(5.0, 30.0)
    phase = generator.uniform(0.0, 2 * math.pi)
    sigma = AMPLITUDE / math.sqrt(2 * 10 ** (snr_db / 10))
    full = np.zeros(lead + len(stream) + 200)
    full[lead:lead + len(stream)] = stream
    link = channel.default_channel()
    link.update({"paths": [(delay, AMPLITUDE * complex(math.cos(phase), math.sin(phase)))],
                 "ppm": ppm, "sigma": sigma, "seed": seed, "reference": lead})
    count = len(full) // 8 * 8
    adc_i, adc_q = channel.adc(chain.render(link, full, count), 0.0)
    front = chain.FrontEnd(adc_i, adc_q)
    front.load(0, cfo.word_for_ppm(ppm))

    # grid of the tracking windows and bursts, slipped at half a sample from the reference
    e = ppm * 1e-6
    first = TEMPLATE_FIRST[symbol]
    origin = link["latency"] + lead + delay - 8
    reference = origin + first * symbol / (1 + e)
    offset = generator.randrange(spread)

    def drift(m):
        return (m - first * symbol) * (1 / (1 + e) - 1)

    def slips(m):
        return int(math.floor(drift(m) + 0.5))

    def grid(m):
        return int(math.floor(reference)) - offset + (m - first * symbol) + slips(m)

    def residual(m):
        return round(128 * (drift(m) - slips(m)))

    # template from the accumulation start to the preamble-end symbol (SFD element -1)
    template = np.zeros(32, dtype=complex)
    weighted = 0.0
    total = 0
    elements = config["sfd"]
    for u in range(first, PSR + 1):
        weight = 1 if u < PSR else elements[0]
        template += chain.window_at(front, grid(u * symbol) - 16, config["code"], spread)
        weighted += weight * (drift(u * symbol + symbol / 2) - slips(u * symbol + symbol / 2))
        total += weight
    res_tpl = round(128 * weighted / total)
    template = [complex(int(round(t.real)), int(round(t.imag))) for t in template]

    # weight schedule cycle by cycle over the PHR
    phr = places["phr"]
    renewal = data.WeightRenewal(template)
    if contiguous:
        strongest = renewal.taps[0]
        near = [t for t in range(strongest - 2, strongest + 3) if t != strongest and 0 <= t < 32]
        near.sort(key=lambda t: -(abs(template[t].real) + abs(template[t].imag)))
        renewal.taps = [strongest] + near[:data.FINGERS - 1]
        largest = max(max(abs(int(template[t].real)), abs(int(template[t].imag)))
                      for t in renewal.taps)
        renewal.shift = 0
        while largest >= 1 << (7 + renewal.shift):
            renewal.shift += 1
        renewal.scan = [(int(template[t].real) >> renewal.shift,
                         int(template[t].imag) >> renewal.shift) for t in renewal.taps]
    offsets = [t - data.TEMPLATE_CENTRE for t in renewal.taps]
    chips = air.BURST_CHIPS[(config["prf"], air.RATE_LOW)]
    samples = air.SYMBOL_SAMPLES[air.RATE_LOW]
    z = coding.scrambler(coding.scrambler_seed(config["code"]), air.PHR_SYMBOLS * chips)
    first_cycle = grid(phr) // 8
    last_cycle = grid(phr + air.PHR_SYMBOLS * samples) // 8 + 8
    in_force = {}
    for cycle in range(first_cycle, last_cycle + 1):
        m = 8 * cycle - grid(phr) + phr
        renewal.step(cycle, renew, True, residual(m), slips(m) % data.SLIP_COUNT_MOD, res_tpl,
                     True)
        if early and renewal.in_force is None and renewal.running is not None:
            renewal.in_force = renewal.running[1:]
        in_force[cycle] = renewal.in_force

    # rake, soft metrics and Viterbi
    out_i = front.out_i
    out_q = front.out_q
    pairs = []
    level = None
    for j in range(air.PHR_SYMBOLS):
        hop = int(z[j * chips]) if air.HOP_POSITIONS[config["prf"]] == 2 else 0
        reference_chips = 1 - 2 * z[j * chips:(j + 1) * chips].astype(np.int64)
        nominal = phr + samples * j + hop * chips
        close = (grid(nominal + samples // 2 + chips - 1) >> 3) + 5
        count = slips(nominal + samples // 2) % data.SLIP_COUNT_MOD
        forced = in_force.get(close)
        if forced is None:
            weights = renewal.scan
        else:
            sets, set_count = forced
            weights = sets[data.set_choice(count, set_count)]
        real = []
        for position in (0, 1):
            start = grid(nominal + position * samples // 2)
            value = 0
            for offset_f, (weight_i, weight_q) in zip(offsets, weights):
                index = start + offset_f + np.arange(chips)
                value += weight_i * int(np.dot(reference_chips, out_i[index])) \
                    + weight_q * int(np.dot(reference_chips, out_q[index]))
            real.append(value)
        select = 1 if abs(real[1]) > abs(real[0]) else 0
        peak = max(abs(real[0]), abs(real[1]))
        if level is None:
            level = peak
        pairs.append((soft_value(abs(real[1]) - abs(real[0]), level),
                      soft_value(-real[select], level), abs(real[1]) - abs(real[0]),
                      -real[select]))
        level += (peak - level) >> 3
    if quantized:
        bits = check_data.viterbi_exact([pair[:2] for pair in pairs])[:air.PHR_BITS]
    else:
        bits = list(coding.viterbi_decode([-float(pair[2]) for pair in pairs],
                                          [-float(pair[3]) for pair in pairs]))[:air.PHR_BITS]
    return coding.crc16(bits) == 0


# ----------------------------------------------------------------------------
# Float rake with the true channel
# ----------------------------------------------------------------------------

def float_frame(config, snr_db, generator):
    sigma = AMPLITUDE / math.sqrt(2 * 10 ** (snr_db / 10))
    rng = np.random.default_rng(generator.randrange(1 << 30))
    result = data.reference_link(config, AMPLITUDE, sigma, generator.uniform(5.0, 30.0), rng)
    return result["phr"]["crc_ok"]


def crossing(points):
    """SNR of FAIL_TARGET failures, on a log scale between the points around it."""
    for (snr_a, rate_a), (snr_b, rate_b) in zip(points, points[1:]):
        if rate_a >= FAIL_TARGET > rate_b:
            if rate_b == 0:
                return snr_b
            la, lb = math.log(rate_a), math.log(rate_b)
            return snr_a + (math.log(FAIL_TARGET) - la) / (lb - la) * (snr_b - snr_a)
    return math.nan


def main(argv):
    low, high, step = -4.0, 4.0, 1.0
    soft = "--soft" in argv
    if soft:
        argv.remove("--soft")
    early = "--early" in argv
    if early:
        argv.remove("--early")
    contiguous = "--contiguous" in argv
    if contiguous:
        argv.remove("--contiguous")
    if "--snr" in argv:
        at = argv.index("--snr")
        low, high, step = (float(v) for v in argv[at + 1:at + 4])
        del argv[at:at + 4]
    frames = int(argv[0]) if argv else 100
    symbols = [int(v) for v in argv[1:]] or [124, 254]
    snrs = np.arange(low, high + step / 2, step)
    for symbol in symbols:
        results = {"float, true channel": [], "bit-exact, renewed": [], "bit-exact, scan set": []}
        if soft:
            results["renewed, float soft"] = []
        if early:
            results["renewed, first set at the PHR start"] = []
        if contiguous:
            results["renewed, contiguous fingers, first set at the PHR start"] = []
        for snr in snrs:
            generator = random.Random(f"impl-loss-{symbol}-{snr:.2f}")
            failed = {name: 0 for name in results}
            for index in range(frames):
                config = frame_config(symbol, generator)
                ppm = 40.0 if index % 2 == 0 else -40.0
                state = generator.getstate()
                failed["bit-exact, renewed"] += not exact_frame(symbol, config, ppm, snr,
                                                                generator, 60000 + index)
                generator.setstate(state)
                failed["bit-exact, scan set"] += not exact_frame(symbol, config, ppm, snr,
                                                                 generator, 60000 + index,
                                                                 renew=False)
                if soft:
                    after = generator.getstate()
                    generator.setstate(state)
                    failed["renewed, float soft"] += not exact_frame(
                        symbol, config, ppm, snr, generator, 60000 + index, quantized=False)
                    generator.setstate(after)
                if early:
                    after = generator.getstate()
                    generator.setstate(state)
                    failed["renewed, first set at the PHR start"] += not exact_frame(
                        symbol, config, ppm, snr, generator, 60000 + index, early=True)
                    generator.setstate(after)
                if contiguous:
                    after = generator.getstate()
                    generator.setstate(state)
                    failed["renewed, contiguous fingers, first set at the PHR start"] += \
                        not exact_frame(symbol, config, ppm, snr, generator, 60000 + index,
                                        early=True, contiguous=True)
                    generator.setstate(after)
                failed["float, true channel"] += not float_frame(config, snr, generator)
            for name in results:
                results[name].append((float(snr), failed[name] / frames))
            print(f"N = {symbol}, SNR {snr:+.1f} dB: " + ", ".join(
                f"{name} {failed[name]}/{frames}" for name in results), flush=True)
        for name, points in results.items():
            print(f"N = {symbol}: {name}, 10 % PHR failures at {crossing(points):+.2f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
