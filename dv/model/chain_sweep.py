#!/usr/bin/env python3
"""Preamble symbols an FFT window can hold and still fail the peak test, behind a failed burst."""
import argparse
import sys
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver

ACQ_BINS = 16
FREQ_LIMIT = 0.125
GUARD_SYMBOLS = 8
TAIL_SYMBOLS = 160
GOOD_AMPLITUDE = {None: 400.0, 20: 120.0, 0: 400.0, -10: 400.0}
CASES = [(None, False), (20, False), (0, False), (-10, False), (None, True), (20, True), (0, True), (-10, True)]


def one_trial(job):
    """Largest x of a failing window and smallest x of a passing one, in preamble symbols at the
    window's end."""
    seed, ratio_db, noisy = job
    rng = np.random.default_rng(seed)
    good_amplitude = GOOD_AMPLITUDE[ratio_db]
    sigma = model.noise_sigma(good_amplitude, 10.0) if noisy else 0.0
    preamble = [(0, 0)] * model.PREAMBLE_SYMBOLS
    lead = TAIL_SYMBOLS + GUARD_SYMBOLS
    signal, t0 = model.render(preamble, lead, 0, rng.uniform(-FREQ_LIMIT, FREQ_LIMIT), rng.uniform(0.0, 2.0 * np.pi),
                              rng.uniform(0.0, 4.0), good_amplitude, sigma, rng)

    # The failed burst's random payload ends GUARD_SYMBOLS before the preamble
    if ratio_db is not None:
        tail = [tuple(pair) for pair in rng.integers(0, 2, (TAIL_SYMBOLS, 2))]
        failed, _ = model.render(tail, 0, GUARD_SYMBOLS + model.PREAMBLE_SYMBOLS, rng.uniform(-FREQ_LIMIT, FREQ_LIMIT),
                                 rng.uniform(0.0, 2.0 * np.pi), rng.uniform(0.0, 4.0),
                                 good_amplitude * 10.0 ** (ratio_db / 20.0))
        signal = signal + failed
    rail_i, rail_q = model.quantize(signal)
    samples = rail_i + 1j * rail_q

    # Every window end from 16 symbols before the preamble to 136 symbols into it
    worst = None
    first = None
    for end in range(int(t0) - 64, int(t0) + 4 * 136):
        detection = end - bdm_receiver.TRACK_START
        _, passed = bdm_receiver.acquire(samples, detection, ACQ_BINS)
        if not passed:
            worst = (end - t0) / 4.0
        elif first is None:
            first = (end - t0) / 4.0
    return worst, first


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=200, help="bursts drawn per case")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--processes", type=int, default=3)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    rows = []
    with Pool(args.processes) as pool:
        for ratio_db, noisy in CASES:
            jobs = [(int(rng.integers(0, 2 ** 63)), ratio_db, noisy) for _ in range(args.trials)]
            results = np.array(pool.map(one_trial, jobs, chunksize=4), dtype=float)
            worst, first = results[:, 0], results[:, 1]
            before = "silence" if ratio_db is None else f"failed burst {ratio_db:+d} dB"
            rows.append((before, "10 dB" if noisy else "noise-free", f"{np.max(worst):.2f}",
                         f"{np.percentile(worst, 99):.2f}", f"{np.median(worst):.2f}", f"{np.min(first):.2f}"))
    header = ("Before the preamble", "Good burst", "Largest failing x", "99th percentile", "Median",
              "Smallest passing x")
    widths = [max(len(row[c]) for row in rows + [header]) for c in range(len(header))]
    print(f"{args.trials} draws per case, x in preamble symbols at the FFT window's end")
    for row in [header] + rows:
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
