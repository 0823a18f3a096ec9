#!/usr/bin/env python3
"""Preamble symbols an FFT window can hold and still fail the peak test, behind a failed burst, and
how far off the coarse frequency of a window that passes can be."""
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
# Links that pass with fewer preamble symbols than this end their UW past the search limit
COVERED_X = 7.5
CASES = [(None, False), (20, False), (0, False), (-10, False), (None, True), (20, True), (0, True), (-10, True)]


def one_trial(job):
    """Largest x of a failing window and smallest x of a passing one, in preamble symbols at the
    window's end. For the passing windows with x of COVERED_X or more, their count, the largest
    coarse frequency error in FFT bins and the counts more than 1 and more than 4 bins off."""
    seed, ratio_db, noisy = job
    rng = np.random.default_rng(seed)
    good_amplitude = GOOD_AMPLITUDE[ratio_db]
    sigma = model.noise_sigma(good_amplitude, 10.0) if noisy else 0.0
    preamble = [(0, 0)] * model.PREAMBLE_SYMBOLS
    lead = TAIL_SYMBOLS + GUARD_SYMBOLS
    freq = rng.uniform(-FREQ_LIMIT, FREQ_LIMIT)
    signal, t0 = model.render(preamble, lead, 0, freq, rng.uniform(0.0, 2.0 * np.pi), rng.uniform(0.0, 4.0),
                              good_amplitude, sigma, rng)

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
    errors = []
    for end in range(int(t0) - 64, int(t0) + 4 * 136):
        detection = end - bdm_receiver.TRACK_START
        coarse, passed = bdm_receiver.acquire(samples, detection, ACQ_BINS)
        x = (end - t0) / 4.0
        if not passed:
            worst = x
            continue
        if first is None:
            first = x
        if x >= COVERED_X:
            errors.append(abs(coarse - freq) * bdm_receiver.FFT_POINTS)
    errors = np.array(errors)
    return worst, first, len(errors), np.max(errors, initial=0.0), np.sum(errors > 1.0), np.sum(errors > 4.0)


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
            worst, first, passes, coarse_error = results[:, 0], results[:, 1], results[:, 2], results[:, 3]
            over_one, over_four = np.sum(results[:, 4]), int(np.sum(results[:, 5]))
            before = "silence" if ratio_db is None else f"failed burst {ratio_db:+d} dB"
            rows.append((before, "10 dB" if noisy else "noise-free", f"{np.max(worst):.2f}",
                         f"{np.percentile(worst, 99):.2f}", f"{np.median(worst):.2f}", f"{np.min(first):.2f}",
                         f"{np.max(coarse_error):.2f}", f"{over_one / np.sum(passes):.4f}",
                         f"{over_four} of {int(np.sum(passes))}"))
    header = ("Before the preamble", "Good burst", "Largest failing x", "99th percentile", "Median",
              "Smallest passing x", "Largest coarse error", "Over 1 bin", "Over 4 bins")
    widths = [max(len(row[c]) for row in rows + [header]) for c in range(len(header))]
    print(f"{args.trials} draws per case, x in preamble symbols at the FFT window's end, coarse errors in bins "
          f"of the passing window positions with x of {COVERED_X} or more")
    for row in [header] + rows:
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
