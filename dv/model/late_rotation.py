#!/usr/bin/env python3
"""UW rotation of the floating-point receiver on bursts detected late in their preamble."""
import argparse
import math
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver

AMPLITUDE = 400.0
ACQ_BINS = 16
LEAD = 200


def render(symbols, rotation, freq, phase, offset, sigma, rng):
    """Burst at 4 samples per symbol with the UW and everything after it turned by j^rotation
    against the preamble's carrier, noise through the matched filter as in bdm_model.render."""
    values = (1.0 - 2.0 * symbols[:, 0]) + 1j * (1.0 - 2.0 * symbols[:, 1])
    total = 4 * (LEAD + len(values) + 16)
    t0 = 4.0 * LEAD + offset
    signal = model.turned_pulses(values, LEAD, total, offset, rotation)
    signal = AMPLITUDE * signal * np.exp(1j * (2.0 * np.pi * freq * (np.arange(total) - t0) / 4.0 + phase))
    if sigma > 0.0:
        filter_taps = model.root_raised_cosine_taps()
        white = sigma * (rng.standard_normal(total + len(filter_taps)) +
                         1j * rng.standard_normal(total + len(filter_taps)))
        signal = signal + np.convolve(white, filter_taps, mode="valid")[:total]
    return signal, t0


def burst(job):
    """Window offset into the preamble, the rotation sent and the one reported (None without a
    report) for one burst at a random offset, phase, timing and rotation."""
    seed, esn0_db, first, last, freq_limit, reference = job
    bdm_receiver.ROTATION_FROM_REFERENCE = reference
    rng = np.random.default_rng(seed)
    rotation = int(rng.integers(0, 4))
    uw_select = int(rng.integers(0, 4))
    word = model.header_word(0, 1, 1, 1, 0)
    codewords = [model.rs_encode([int(rng.integers(0, 256))], 8)]
    symbols = np.array(model.burst_symbols(word, model.crc8(word), uw_select, codewords, 0), dtype=float)
    freq = rng.uniform(-freq_limit, freq_limit)
    phase = rng.uniform(0.0, 2.0 * np.pi)
    offset = rng.uniform(0.0, 4.0)
    sigma = 0.0 if esn0_db is None else model.noise_sigma(AMPLITUDE, esn0_db)
    signal, t0 = render(symbols, rotation, freq, phase, offset, sigma, rng)
    rail_i, rail_q = model.quantize(signal)
    floor = sigma if sigma > 0.0 else AMPLITUDE / 10.0
    threshold = (4.0 * floor ** 2 + 2.0 * AMPLITUDE ** 2) / 2.0
    window = int(rng.integers(first, last + 1))
    opening = int(math.floor(t0 + 4 * window)) // 4 * 4
    report = bdm_receiver.receive(rail_i + 1j * rail_q, threshold, ACQ_BINS, uw_select, window=(opening, None))
    return window, rotation, None if report is None else report["rotation"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bursts", type=int, default=1000)
    parser.add_argument("--esn0", type=float, default=None, help="Es/N0 in dB, noise-free without")
    parser.add_argument("--first", type=int, default=105, help="earliest window, symbols into the preamble")
    parser.add_argument("--last", type=int, default=119, help="latest window, symbols into the preamble")
    parser.add_argument("--freq", type=float, default=0.12, help="largest offset in cycles per symbol")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--peak-rotation", action="store_true", help="report the rotation of the UW peak")
    args = parser.parse_args()
    jobs = [(args.seed * 1000003 + k, args.esn0, args.first, args.last, args.freq, not args.peak_rotation)
            for k in range(args.bursts)]
    with Pool(args.processes) as pool:
        results = pool.map(burst, jobs, chunksize=4)
    reported = [(window, sent, read) for window, sent, read in results if read is not None]
    wrong = sum(read != sent for _, sent, read in reported)
    level = "noise-free" if args.esn0 is None else f"{args.esn0:g} dB"
    print(f"{level}, windows {args.first} to {args.last} symbols in: {wrong} of {len(reported)} reports with "
          f"another rotation than sent ({100.0 * wrong / max(len(reported), 1):.1f} %), "
          f"{len(results) - len(reported)} bursts without a report")


if __name__ == "__main__":
    main()
