#!/usr/bin/env python3
"""Lock detector margins of the floating-point receiver on the short bursts of toa_offset."""
import argparse
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver

ACQ_BINS = 32
FREQ_LIMIT = 0.25


class WatchedLock(bdm_receiver.LockDetector):
    """The receiver's lock detector, which keeps the burst going and notes the lowest level and
    surplus against the amplitude, the means of their terms, and whether lock would have dropped."""

    last = None

    def __init__(self, amplitude):
        super().__init__(amplitude)
        self.lowest_level = np.inf
        self.lowest_surplus = np.inf
        self.level_terms = []
        self.surplus_terms = []
        self.dropped = False
        WatchedLock.last = self

    def update(self, values):
        locked = super().update(values)
        self.dropped = self.dropped or not locked
        self.lowest_level = min(self.lowest_level, self.level / self.amplitude)
        self.lowest_surplus = min(self.lowest_surplus, self.surplus / self.amplitude)
        level = abs(values[1].real) + abs(values[3].imag)
        self.level_terms.append(level / self.amplitude)
        self.surplus_terms.append((level - abs(values[1].imag) - abs(values[3].real)) / self.amplitude)
        return True


bdm_receiver.LockDetector = WatchedLock


def one_burst(job):
    seed, esn0_db, low, high = job
    rng = np.random.default_rng(seed)
    kprime = int(rng.integers(1, 9))
    data = [int(value) for value in rng.integers(0, 256, kprime)]
    word = model.header_word(0, 1, kprime, 1, 0)
    symbols = model.burst_symbols(word, model.crc8(word), 0, [model.rs_encode(data, 8)], 0)
    amplitude = float(rng.integers(160, 676))
    freq = rng.uniform(low, high) * (1.0 if rng.integers(0, 2) else -1.0)
    phase = rng.uniform(0.0, 2.0 * np.pi)
    offset = rng.uniform(0.0, 4.0)
    sigma = model.noise_sigma(amplitude, esn0_db)
    signal, _ = model.render(symbols, int(rng.integers(16, 65)), 16, freq, phase, offset, amplitude, sigma, rng,
                             before_filter=True)
    rail_i, rail_q = model.quantize(signal)
    threshold = (4.0 * sigma ** 2 + 2.0 * amplitude ** 2) / 2.0
    WatchedLock.last = None
    report = bdm_receiver.receive(rail_i + 1j * rail_q, threshold, ACQ_BINS, 0)
    lock = WatchedLock.last
    if report is None or lock is None:
        return None
    decoded = report["status"] == "ok" and report["bytes"] == data
    return (decoded, lock.dropped, lock.lowest_level, lock.lowest_surplus, float(np.mean(lock.level_terms)),
            float(np.mean(lock.surplus_terms)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--esn0", type=float, default=6.0)
    parser.add_argument("--low", type=float, default=0.1875, help="lowest offset, cycles per symbol")
    parser.add_argument("--high", type=float, default=FREQ_LIMIT, help="highest offset, cycles per symbol")
    parser.add_argument("--bursts", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--processes", type=int, default=3)
    args = parser.parse_args()
    jobs = [(args.seed * 1000003 + k, args.esn0, args.low, args.high) for k in range(args.bursts)]
    with Pool(args.processes) as pool:
        results = [result for result in pool.map(one_burst, jobs, chunksize=8) if result is not None]
    good = [result for result in results if result[0]]
    lowest_level = np.array([result[2] for result in good])
    lowest_surplus = np.array([result[3] for result in good])
    print(f"Es/N0 {args.esn0} dB, offset {args.low} to {args.high}: {args.bursts} bursts, {len(results)} reports, "
          f"{len(good)} decoded with lock ignored")
    print(f"level: mean {np.mean([result[4] for result in good]):.3f}, lowest {lowest_level.min():.3f}, "
          f"1 % below {np.percentile(lowest_level, 1):.3f}")
    print(f"surplus: mean {np.mean([result[5] for result in good]):.3f}, lowest {lowest_surplus.min():.3f}, "
          f"1 % below {np.percentile(lowest_surplus, 1):.3f}")
    print(f"lock dropped on {sum(result[1] for result in results)} bursts, "
          f"{sum(result[1] for result in good)} of them decodable")


if __name__ == "__main__":
    main()
