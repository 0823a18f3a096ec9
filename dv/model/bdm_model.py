#!/usr/bin/env python3
"""Transmitter, channelizer, channel codes and TOA bound of the Spreadwing-BDM floating-point model."""
import argparse

import numpy as np
import reedsolo

PREAMBLE_SYMBOLS = 256
UW_SYMBOLS = 64
HEADER_SYMBOLS = 46
UW_LAST_SYMBOL = PREAMBLE_SYMBOLS + UW_SYMBOLS - 1
ROLLOFF = 0.35
PULSE_SPAN = 12
NOISE_SPAN = 8

UW_PATTERNS = [
    0xab21157a2776f66a70887c31234cdbab,
    0x464fde2cc82c35abc31fc5fc440d9f44,
    0x33e055da6898e5c16f2c92bbec598335,
    0x586e4bfc8e815c31253e6a25e37d0ba6,
]

# Puncture patterns as X and Y rows, one column per input bit of the period
PUNCTURE = [
    ("1", "1"),
    ("10", "11"),
    ("101", "110"),
    ("10101", "11010"),
    ("1000101", "1111010"),
]
RATE_VALUE = [1 / 2, 2 / 3, 3 / 4, 5 / 6, 7 / 8]
RATE_LABEL = ["1/2", "2/3", "3/4", "5/6", "7/8"]
GEN_X = 0o171
GEN_Y = 0o133


# Coding

def crc8(word):
    crc = 0xFF
    for i in range(31, -1, -1):
        feedback = ((crc >> 7) ^ (word >> i)) & 1
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def parity7(value):
    return bin(value).count("1") & 1


def conv_encode(bits, rate):
    x_row, y_row = PUNCTURE[rate]
    period = len(x_row)
    state = 0
    out = []
    for n, bit in enumerate(bits):
        state = ((bit & 1) << 6) | (state >> 1)
        column = n % period
        if x_row[column] == "1":
            out.append(parity7(state & GEN_X))
        if y_row[column] == "1":
            out.append(parity7(state & GEN_Y))
    return out


def rs_codec(t):
    return reedsolo.RSCodec(2 * t, nsize=255, fcr=0, prim=0x11D, generator=2)


def rs_encode(data, t):
    return list(rs_codec(t).encode(bytearray(data)))


def bytes_to_bits(values):
    return [(value >> i) & 1 for value in values for i in range(7, -1, -1)]


def header_word(rate, rs_code, kprime, depth, spare):
    return (rate << 29) | (rs_code << 28) | (kprime << 20) | ((depth - 1) << 17) | spare


def payload_bits(codewords):
    depth = len(codewords)
    length = len(codewords[0])
    stream = [codewords[j % depth][j // depth] for j in range(depth * length)]
    return bytes_to_bits(stream) + [0] * 6


def coded_to_symbols(coded):
    if len(coded) % 2:
        coded = coded + [0]
    return list(zip(coded[0::2], coded[1::2]))


def burst_symbols(word, crc, uw_select, codewords, rate):
    """Bit pairs (I, Q) of a whole burst, a set bit being sent as -1."""
    symbols = [(0, 0)] * PREAMBLE_SYMBOLS
    pattern = UW_PATTERNS[uw_select]
    for k in range(UW_SYMBOLS):
        symbols.append(((pattern >> (127 - 2 * k)) & 1, (pattern >> (126 - 2 * k)) & 1))
    header = [(word >> i) & 1 for i in range(31, -1, -1)] + [(crc >> i) & 1 for i in range(7, -1, -1)] + [0] * 6
    symbols += coded_to_symbols(conv_encode(header, 0))
    symbols += coded_to_symbols(conv_encode(payload_bits(codewords), rate))
    return symbols


# Channelizer

def raised_cosine(t):
    t = np.asarray(t, dtype=float)
    denominator = 1.0 - (2.0 * ROLLOFF * t) ** 2
    singular = np.abs(denominator) < 1e-9
    safe = np.where(singular, 1.0, denominator)
    value = np.sinc(t) * np.cos(np.pi * ROLLOFF * t) / safe
    edge = np.pi / 4.0 * np.sinc(1.0 / (2.0 * ROLLOFF))
    return np.where(singular, edge, value)


def root_raised_cosine(t):
    """Unnormalized root raised cosine, t in symbols."""
    t = np.atleast_1d(np.asarray(t, dtype=float))
    b = ROLLOFF
    taps = np.empty_like(t)
    for index, value in enumerate(t):
        if value == 0.0:
            taps[index] = 1.0 - b + 4.0 * b / np.pi
        elif abs(abs(4.0 * b * value) - 1.0) < 1e-12:
            taps[index] = b / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * b))
                                            + (1 - 2 / np.pi) * np.cos(np.pi / (4 * b)))
        else:
            taps[index] = ((np.sin(np.pi * value * (1 - b)) + 4 * b * value * np.cos(np.pi * value * (1 + b)))
                           / (np.pi * value * (1 - (4 * b * value) ** 2)))
    return taps


def root_raised_cosine_taps(sps=4, span=NOISE_SPAN):
    taps = root_raised_cosine(np.arange(-sps * span, sps * span + 1) / sps)
    return taps / np.sqrt(np.sum(taps ** 2))


def turned_pulses(values, lead, total, offset, rotation):
    """Unit-amplitude raised-cosine rails of the symbols at 4 samples per symbol, the UW and
    everything after it turned by j^rotation against the preamble's carrier"""
    span = 4 * PULSE_SPAN
    taps = np.arange(-span, span + 1)
    signal = np.zeros(total, dtype=complex)
    parts = ((0, PREAMBLE_SYMBOLS, 1.0), (PREAMBLE_SYMBOLS, len(values), 1j ** rotation))
    for first, last, turn in parts:
        rail_i = np.zeros(total + 2 * span)
        rail_q = np.zeros(total + 2 * span)
        rail_i[4 * lead + 4 * np.arange(first, last)] = values[first:last].real
        rail_q[4 * lead + 4 * np.arange(first, last)] = values[first:last].imag
        pulse_i = np.convolve(rail_i, raised_cosine((taps - offset) / 4.0))[span:span + total]
        pulse_q = np.convolve(rail_q, raised_cosine((taps - offset - 2.0) / 4.0))[span:span + total]
        signal += turn * (pulse_i + 1j * pulse_q)
    return signal


def render(symbols, lead, guard, freq, phase, offset, amplitude, sigma=0.0, rng=None, drop=None,
           before_filter=False):
    """Matched-filter output at 4 samples per symbol before quantization.

    offset is the I-rail instant of symbol 0 within its first sample period, in samples.
    freq is in cycles per symbol and phase in radians. With before_filter the carrier and the
    white noise go in ahead of the receive filter (render_before_filter)."""
    if before_filter:
        return render_before_filter(symbols, lead, guard, freq, phase, offset, amplitude, sigma, rng, drop)
    symbols = np.asarray(symbols, dtype=float)
    count = len(symbols) if drop is None else drop
    total = 4 * (lead + len(symbols) + guard)
    t0 = 4.0 * lead + offset
    n = np.arange(total)
    span = 4 * PULSE_SPAN
    taps = np.arange(-span, span + 1)
    impulses_i = np.zeros(total + 2 * span)
    impulses_q = np.zeros(total + 2 * span)
    impulses_i[4 * lead + 4 * np.arange(count)] = 1.0 - 2.0 * symbols[:count, 0]
    impulses_q[4 * lead + 4 * np.arange(count)] = 1.0 - 2.0 * symbols[:count, 1]
    rail_i = np.convolve(impulses_i, raised_cosine((taps - offset) / 4.0))[span:span + total]
    rail_q = np.convolve(impulses_q, raised_cosine((taps - offset - 2.0) / 4.0))[span:span + total]
    signal = amplitude * (rail_i + 1j * rail_q)
    theta = 2.0 * np.pi * freq * (n - t0) / 4.0 + phase
    signal = signal * np.exp(1j * theta)
    if sigma > 0.0:
        taps = root_raised_cosine_taps()
        white = sigma * (rng.standard_normal(total + len(taps)) + 1j * rng.standard_normal(total + len(taps)))
        signal = signal + np.convolve(white, taps, mode="valid")[:total]
    return signal, t0


def render_before_filter(symbols, lead, guard, freq, phase, offset, amplitude, sigma=0.0, rng=None, drop=None):
    """Root-raised-cosine transmit pulses, then the carrier and white noise, then the receive filter.

    Both filters have unit energy on the sample grid and span PULSE_SPAN symbols, so at zero
    offset the pulse is the raised cosine of render and the noise has the same variance."""
    symbols = np.asarray(symbols, dtype=float)
    count = len(symbols) if drop is None else drop
    total = 4 * (lead + len(symbols) + guard)
    t0 = 4.0 * lead + offset
    span = 4 * PULSE_SPAN
    grid = np.arange(-span, span + 1)
    scale = np.sqrt(np.sum(root_raised_cosine(grid / 4.0) ** 2))
    receive = root_raised_cosine(grid / 4.0) / scale
    length = total + 2 * span
    impulses_i = np.zeros(length)
    impulses_q = np.zeros(length)
    impulses_i[span + 4 * lead + 4 * np.arange(count)] = 1.0 - 2.0 * symbols[:count, 0]
    impulses_q[span + 4 * lead + 4 * np.arange(count)] = 1.0 - 2.0 * symbols[:count, 1]
    pulse_i = root_raised_cosine((grid - offset) / 4.0) / scale
    pulse_q = root_raised_cosine((grid - offset - 2.0) / 4.0) / scale
    rail_i = np.convolve(impulses_i, pulse_i)[span:span + length]
    rail_q = np.convolve(impulses_q, pulse_q)[span:span + length]
    n = np.arange(length) - span
    theta = 2.0 * np.pi * freq * (n - t0) / 4.0 + phase
    sent = amplitude * (rail_i + 1j * rail_q) * np.exp(1j * theta)
    if sigma > 0.0:
        sent = sent + sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
    return np.convolve(sent, receive, mode="valid"), t0


def quantize(signal):
    rail_i = np.clip(np.floor(signal.real + 0.5), -2048, 2047).astype(int)
    rail_q = np.clip(np.floor(signal.imag + 0.5), -2048, 2047).astype(int)
    return rail_i, rail_q


def noise_sigma(amplitude, esn0_db):
    """Per-rail noise after the matched filter for a per-rail amplitude at the symbol instants."""
    return amplitude / np.sqrt(10.0 ** (esn0_db / 10.0))


# Bounds

def toa_mcrb(esn0_db, symbols=UW_SYMBOLS, rolloff=ROLLOFF):
    """Modified Cramer-Rao bound of a data-aided timing estimate, in symbols squared."""
    xi = 1.0 / 12.0 + rolloff ** 2 * (0.25 - 2.0 / np.pi ** 2)
    return 1.0 / (8.0 * np.pi ** 2 * xi * symbols * 10.0 ** (esn0_db / 10.0))


def toa_mcrb_numeric(esn0_db, symbols=UW_SYMBOLS, sps=64):
    """Same bound from the pulse derivative on a fine grid, as a check of the closed form."""
    t = np.arange(-40 * sps, 40 * sps + 1) / sps
    spectrum_grid = np.fft.fftfreq(len(t), d=1.0 / sps)
    rc = raised_cosine(t)
    magnitude = np.abs(np.fft.fft(rc))
    power = magnitude / np.sum(magnitude)
    xi = np.sum(spectrum_grid ** 2 * power)
    return 1.0 / (8.0 * np.pi ** 2 * xi * symbols * 10.0 ** (esn0_db / 10.0))


# Receiver

def viterbi(soft, rate, steps):
    """Soft-input Viterbi from state 0 to state 0. soft holds one value per kept coded bit,
    positive for a sent 0. Returns the decoded input bits."""
    x_row, y_row = PUNCTURE[rate]
    period = len(x_row)
    states = 64
    # Trellis: state holds the last six inputs with the newest at bit 5
    metric = np.full(states, -1e18)
    metric[0] = 0.0
    decisions = np.zeros((steps, states), dtype=np.int8)
    position = 0
    predecessors = np.zeros((states, 2), dtype=int)
    branch_x = np.zeros((states, 2))
    branch_y = np.zeros((states, 2))
    for state in range(states):
        for choice in range(2):
            oldest = choice
            previous = ((state << 1) & 0x3F) | oldest
            register = ((state >> 5) << 6) | previous
            predecessors[state, choice] = previous
            branch_x[state, choice] = 1 - 2 * parity7(register & GEN_X)
            branch_y[state, choice] = 1 - 2 * parity7(register & GEN_Y)
    for step in range(steps):
        column = step % period
        gain = np.zeros((states, 2))
        if x_row[column] == "1":
            gain += branch_x * soft[position]
            position += 1
        if y_row[column] == "1":
            gain += branch_y * soft[position]
            position += 1
        candidates = metric[predecessors] + gain
        choice = np.argmax(candidates, axis=1)
        metric = candidates[np.arange(states), choice]
        decisions[step] = choice
    state = 0
    bits = np.zeros(steps, dtype=int)
    for step in range(steps - 1, -1, -1):
        bits[step] = state >> 5
        state = predecessors[state, decisions[step, state]]
    return bits


def simulate(rate, esn0_db, rng, kprime=32, depth=1, rs_code=0, amplitude=400.0, acq_bins=16, before_filter=False):
    """One burst through the channel and the receiver. Returns (ok, toa error in 1/64 symbol)."""
    import bdm_receiver

    t = 16 if rs_code == 0 else 8
    data = [list(rng.integers(0, 256, kprime)) for _ in range(depth)]
    codewords = [rs_encode(block, t) for block in data]
    word = header_word(rate, rs_code, kprime, depth, 0)
    symbols = burst_symbols(word, crc8(word), 0, codewords, rate)
    lead = 32
    offset = rng.uniform(0, 4)
    freq = rng.uniform(-acq_bins / 128.0, acq_bins / 128.0)
    phase = rng.uniform(0, 2 * np.pi)
    sigma = noise_sigma(amplitude, esn0_db)
    signal, t0 = render(symbols, lead, 16, freq, phase, offset, amplitude, sigma, rng, before_filter=before_filter)
    rail_i, rail_q = quantize(signal)
    threshold = (2.0 * sigma ** 2 + 2.0 * amplitude ** 2 + 2.0 * sigma ** 2) / 2.0
    report = bdm_receiver.receive(rail_i + 1j * rail_q, threshold, acq_bins, 0)
    if report is None:
        return False, None
    toa_true = 16.0 * (t0 + 4 * UW_LAST_SYMBOL)
    ok = report["status"] == "ok" and report["bytes"] == [value for block in data for value in block]
    return ok, report["toa"] - toa_true


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mcrb", action="store_true", help="print the TOA bound at 6 and 10 dB")
    parser.add_argument("--per", type=int, default=-1, help="sweep packet error rate for this inner rate")
    parser.add_argument("--toa", type=float, default=None, help="TOA RMS error at this Es/N0")
    parser.add_argument("--before-filter", action="store_true",
                        help="--toa with the carrier ahead of the matched filter and offsets up to 0.25")
    parser.add_argument("--bursts", type=int, default=200)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    if args.mcrb:
        for esn0 in (6.0, 10.0):
            bound = np.sqrt(toa_mcrb(esn0))
            print(f"Es/N0 {esn0:4.1f} dB: MCRB {bound:.5f} symbol ({64 * bound:.3f}/64), "
                  f"numeric {np.sqrt(toa_mcrb_numeric(esn0)):.5f}, 1.5x {96 * bound:.3f}/64")
    if args.toa is not None:
        acq_bins = 32 if args.before_filter else 16
        runs = (simulate(0, args.toa, rng, acq_bins=acq_bins, before_filter=args.before_filter)
                for _ in range(args.bursts))
        errors = np.array([error for _, error in runs if error is not None])
        print(f"Es/N0 {args.toa} dB: TOA mean {errors.mean():.3f} RMS {np.sqrt(np.mean(errors ** 2)):.3f} "
              f"(1/64 symbol), MCRB {64 * np.sqrt(toa_mcrb(args.toa)):.3f}")
    if args.per >= 0:
        for esn0 in np.arange(1.0, 9.5, 0.5):
            failures = sum(not simulate(args.per, esn0, rng)[0] for _ in range(args.bursts))
            print(f"rate {RATE_VALUE[args.per]:.3f} Es/N0 {esn0:4.1f} dB: PER {failures / args.bursts:.4f}")


if __name__ == "__main__":
    main()
