#!/usr/bin/env python3
"""Early UW misses and UW misses of the floating-point receiver on PER bursts."""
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


def draw_burst(job):
    """Samples of one burst with its data, UW select, carrier offset, lead and the sample of the
    UW's last I-rail instant."""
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
    return dict(samples=rail_i + 1j * rail_q, data=data, uw_select=uw_select, freq=freq, lead=lead,
                uw_end=t0 + 4 * model.UW_LAST_SYMBOL)


def one_burst(job):
    burst = draw_burst(job)
    misses = []
    reports = bdm_receiver.receive_all(burst["samples"], job[2], ACQ_BINS, burst["uw_select"], misses=misses)
    ours = [r for r in reports if abs(r["toa"] - 16.0 * burst["uw_end"]) <= 256.0]
    ok = bool(ours) and ours[0]["status"] == "ok" and ours[0]["bytes"] == burst["data"]
    return job[0], misses, len(reports), ok


def trace(job):
    """Prints every UW search of one burst: its decisions block by block, the soft sums of each
    block, where the UW lies and which candidate was confirmed."""
    burst = draw_burst(job)
    misses = []
    reports = bdm_receiver.receive_all(burst["samples"], job[2], ACQ_BINS, burst["uw_select"], misses=misses)
    print(f"seed {job[0]}: amplitude {job[1]}, threshold {job[2]}, {burst['freq']:.4f} cycle per symbol, "
          f"lead {burst['lead']} symbols, {len(reports)} reports, misses {misses}")
    samples = np.concatenate([burst["samples"], np.zeros(bdm_receiver.SEARCH_SAMPLES)])
    searches = [miss[0] for miss in misses] + [r["detection"] for r in reports]
    for detection in sorted(searches):
        coarse, _ = bdm_receiver.acquire(samples, detection, ACQ_BINS)
        tracker = bdm_receiver.Tracker(samples.tolist(), detection, coarse)
        search = bdm_receiver.UwSearch(burst["uw_select"])
        blocks = bdm_receiver.DataBlocks()
        quadrants = ""
        for visit in range(bdm_receiver.LAST_VISIT + 2):
            values = tracker.record()
            search.add(values, tracker.tau(), tracker.count)
            blocks.add(values, visit, tracker.amplitude)
            quadrants += str(2 * (values[1].real < 0.0) + (values[3].imag < 0.0))
            tracker.update(values)
        found = search.find()
        uw_end = (burst["uw_end"] - detection - bdm_receiver.TRACK_START - 2) / 4.0
        print(f"  D {detection} ({(detection - 4 * burst['lead']) / 4.0:.1f} symbols from the preamble start), "
              f"coarse {coarse:.4f}, UW ends near tracked symbol {uw_end:.1f}, "
              f"candidate {'none' if found is None else found[0]}"
              f"{'' if found is None else f' confirmed on symbol {found[0] + 1}'}")
        for b, (sum_i, sum_q, magnitude, data) in enumerate(blocks.blocks):
            first = bdm_receiver.SEARCH_BLOCK_SYMBOLS * b
            print(f"    block {b:2d} symbols {first:3d}-{first + 15:3d}  {quadrants[first:first + 16]}  "
                  f"S_I {sum_i:4d} S_Q {sum_q:4d} M {magnitude:3d}{' data' if data else ''}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bursts", type=int, default=2000)
    parser.add_argument("--rate", type=int, default=0)
    parser.add_argument("--esn0", type=float, default=2.0, help="Es/N0 in dB")
    parser.add_argument("--kprime", type=int, default=64)
    parser.add_argument("--per-channel", type=int, default=12, help="bursts sharing one threshold")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--no-early-miss", action="store_true", help="switch the early UW miss off")
    parser.add_argument("--trace", type=int, action="append", default=[], metavar="BURST_SEED",
                        help="print the UW searches of the burst drawn with this seed")
    args = parser.parse_args()
    bdm_receiver.EARLY_UW_MISS = not args.no_early_miss

    rng = np.random.default_rng(args.seed)
    jobs = []
    while len(jobs) < args.bursts:
        amplitudes, threshold = channel_plan(rng, args.per_channel, args.esn0)
        for amplitude in amplitudes[:args.bursts - len(jobs)]:
            jobs.append((int(rng.integers(0, 2 ** 63)), int(amplitude), threshold, args.rate, args.esn0,
                         args.kprime))
    if args.trace:
        for job in jobs:
            if job[0] in args.trace:
                trace(job)
        return 0

    with Pool(args.processes) as pool:
        results = pool.map(one_burst, jobs, chunksize=8)

    early = [(seed, miss, ok) for seed, misses, _, ok in results for miss in misses if miss[2]]
    limit = [(seed, miss, ok) for seed, misses, _, ok in results for miss in misses if not miss[2]]
    failed = sum(not ok for _, _, _, ok in results)
    silent = sum(count == 0 for _, _, count, _ in results)
    print(f"{len(results)} bursts at rate {model.RATE_LABEL[args.rate]}, Es/N0 {args.esn0:.2f} dB, k' {args.kprime}: "
          f"{len(early)} searches ended early, {len(limit)} UW misses at the limit, "
          f"{silent} bursts without a report, {failed} not ok "
          f"(early UW miss {'off' if args.no_early_miss else 'on'})")
    for seed, (detection, symbol, _), ok in early + limit:
        print(f"  seed {seed}: D {detection}, search ended at tracked symbol {symbol}, burst {'ok' if ok else 'not ok'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
