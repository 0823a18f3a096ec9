#!/usr/bin/env python3
"""Share of the floating-point receiver's Es/N0 readings outside 1.5 dB, with and without the preamble moments."""
import argparse
import math
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver

ACQ_BINS = 32
LEAD = 200


class WatchedEstimator(bdm_receiver.EsN0Estimator):
    """The receiver's estimator, which keeps every reading it gives"""

    last = None

    def __init__(self, freq=0.0, amplitude=0.0, preamble=None):
        super().__init__(freq, amplitude, preamble)
        self.readings = []
        WatchedEstimator.last = self

    def value(self, freq=0.0):
        reading = super().value(freq)
        self.readings.append(reading)
        return reading


bdm_receiver.EsN0Estimator = WatchedEstimator


def one_burst(job):
    """Es/N0 sent, the reading after the header (that of a hdr_fail report) and the burst's last
    reading, for the header alone, a short burst or a long one"""
    seed, esn0_db, low, high, kind, windows, pooled = job
    bdm_receiver.PREAMBLE_MOMENTS = pooled
    rng = np.random.default_rng(seed)
    rate, kprime = {"header": (0, 8), "short": (4, 1), "long": (0, 100)}[kind]
    data = [int(value) for value in rng.integers(0, 256, kprime)]
    word = model.header_word(rate, 1, kprime, 1, 0)
    uw_select = int(rng.integers(0, 4))
    symbols = model.burst_symbols(word, model.crc8(word), uw_select, [model.rs_encode(data, 8)], rate)
    amplitude = float(rng.integers(200, 700))
    freq = rng.uniform(low, high) * (1.0 if rng.integers(0, 2) else -1.0)
    phase = rng.uniform(0.0, 2.0 * np.pi)
    offset = rng.uniform(0.0, 4.0)
    sigma = model.noise_sigma(amplitude, esn0_db)
    signal, t0 = model.render(symbols, LEAD, 16, freq, phase, offset, amplitude, sigma, rng, before_filter=True)
    rail_i, rail_q = model.quantize(signal)
    threshold = (4.0 * sigma ** 2 + 2.0 * amplitude ** 2) / 2.0
    window = None
    if windows is not None:
        window = (int(math.floor(t0 + 4 * int(rng.integers(windows[0], windows[1] + 1)))) // 4 * 4, None)
    WatchedEstimator.last = None
    report = bdm_receiver.receive(rail_i + 1j * rail_q, threshold, ACQ_BINS, uw_select, window=window)
    if report is None or WatchedEstimator.last is None or not WatchedEstimator.last.readings:
        return None
    readings = WatchedEstimator.last.readings
    return readings[0] - esn0_db, readings[-1] - esn0_db


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--kind", choices=("header", "short", "long"), default="header",
                        help="reading after the header, or the last one of a short (k' = 1, 7/8) or long burst")
    parser.add_argument("--esn0", type=float, default=10.0)
    parser.add_argument("--low", type=float, default=0.0, help="smallest offset ahead of the filter, cycles per symbol")
    parser.add_argument("--high", type=float, default=0.18, help="largest offset")
    parser.add_argument("--window", type=int, nargs=2, default=None, help="window range, symbols into the preamble")
    parser.add_argument("--bursts", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--processes", type=int, default=3)
    args = parser.parse_args()
    point = f"{args.kind}, {args.esn0:g} dB, offset {args.low:g} to {args.high:g}"
    if args.window is not None:
        point += f", windows {args.window[0]} to {args.window[1]}"
    for pooled in (False, True):
        jobs = [(args.seed * 1000003 + k, args.esn0, args.low, args.high, args.kind, args.window, pooled)
                for k in range(args.bursts)]
        with Pool(args.processes) as pool:
            results = [result for result in pool.map(one_burst, jobs, chunksize=4) if result is not None]
        errors = np.array([result[0 if args.kind == "header" else 1] for result in results])
        outside = int(np.sum(np.abs(errors) > 1.5))
        label = "with the preamble" if pooled else "data moments alone"
        print(f"{point}, {label}: {outside} of {len(errors)} outside 1.5 dB ({100.0 * outside / max(len(errors), 1):.1f} %), "
              f"mean {errors.mean():+.2f} dB, sd {errors.std():.2f} dB, lowest {errors.min():+.2f}, highest {errors.max():+.2f}")


if __name__ == "__main__":
    main()
