#!/usr/bin/env python3
"""Early UW search ends and UW misses of the floating-point receiver on PER bursts."""
import argparse
import sys
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver

ACQ_BINS = 16
FREQ_LIMIT = 0.125


def channel_plan(rng, count, esn0_db):
    """Amplitudes of one channel's bursts, 12.5 % above a drawn low, and the threshold midway
    between the highest noise power and the lowest preamble power, as the PER test sets them."""
    low = int(rng.integers(160, 851))
    amplitudes = rng.integers(low, low + low // 8 + 1, count)
    sigmas = model.noise_sigma(amplitudes.astype(float), esn0_db)
    noise = float(np.max(2.0 * sigmas ** 2))
    preamble = float(np.min(2.0 * amplitudes ** 2 + 2.0 * sigmas ** 2))
    return amplitudes, int((noise + preamble) / 2.0)


def one_burst(job):
    seed, amplitude, threshold, rate, esn0_db, kprime = job
    rng = np.random.default_rng(seed)
    data = [int(value) for value in rng.integers(0, 256, kprime)]
    codeword = model.rs_encode(data, 16)
    word = model.header_word(rate, 0, kprime, 1, 0)
    uw_select = int(rng.integers(0, 4))
    symbols = model.burst_symbols(word, model.crc8(word), uw_select, [codeword], rate)
    lead = int(rng.integers(16, 65))
    guard = int(rng.integers(8, 33))
    freq = rng.uniform(-FREQ_LIMIT, FREQ_LIMIT)
    phase = rng.uniform(0.0, 2.0 * np.pi)
    offset = (int(rng.integers(0, 4096)) + 0.5) / 1024.0
    sigma = model.noise_sigma(float(amplitude), esn0_db)
    signal, t0 = model.render(symbols, lead, guard, freq, phase, offset, float(amplitude), sigma, rng)
    rail_i, rail_q = model.quantize(signal)
    misses = []
    reports = bdm_receiver.receive_all(rail_i + 1j * rail_q, threshold, ACQ_BINS, uw_select, misses=misses)
    toa_true = 16.0 * (t0 + 4 * model.UW_LAST_SYMBOL)
    ours = [r for r in reports if abs(r["toa"] - toa_true) <= 256.0]
    ok = bool(ours) and ours[0]["status"] == "ok" and ours[0]["bytes"] == data
    return seed, misses, len(reports), ok, freq, lead


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--rate", type=int, default=0)
    parser.add_argument("--esn0", type=float, default=2.0, help="Es/N0 in dB")
    parser.add_argument("--kprime", type=int, default=64)
    parser.add_argument("--per-channel", type=int, default=12, help="bursts sharing one threshold")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--run-limit", type=int, default=96,
                        help="data run that ends a UW search early")
    args = parser.parse_args()
    bdm_receiver.DATA_RUN_LIMIT = args.run_limit

    rng = np.random.default_rng(args.seed)
    jobs = []
    while len(jobs) < args.bursts:
        amplitudes, threshold = channel_plan(rng, args.per_channel, args.esn0)
        for amplitude in amplitudes[:args.bursts - len(jobs)]:
            jobs.append((int(rng.integers(0, 2 ** 63)), int(amplitude), threshold, args.rate, args.esn0,
                         args.kprime))
    with Pool(args.processes) as pool:
        results = pool.map(one_burst, jobs, chunksize=8)

    early = [(seed, miss) for seed, misses, _, _, _, _ in results for miss in misses if miss[2]]
    limit = [(seed, miss) for seed, misses, _, _, _, _ in results for miss in misses if not miss[2]]
    failed = sum(not ok for _, _, _, ok, _, _ in results)
    silent = sum(count == 0 for _, _, count, _, _, _ in results)
    print(f"{len(results)} bursts at rate {model.RATE_LABEL[args.rate]}, Es/N0 {args.esn0:.2f} dB, k' {args.kprime}: "
          f"{len(early)} searches ended early, {len(limit)} UW misses at the limit, "
          f"{silent} bursts without a report, {failed} not ok (data run limit {args.run_limit})")
    for seed, (detection, symbol, _) in early + limit:
        print(f"  seed {seed}: D {detection}, search ended at tracked symbol {symbol}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
