#!/usr/bin/env python3
"""Quadrant slips of the floating-point receiver on payloads that are a carrier, whole or in runs."""
import argparse
import math
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver

ACQ_BINS = 32
FREQ_LIMIT = 0.25
RUN_MARGIN = 8
PATTERNS = ("zeros", "ones", "run", "random")


class WatchedTracker(bdm_receiver.Tracker):
    """The receiver's tracker, which notes for every symbol after the UW the NCO phase against the
    carrier as sent, the loop frequency and whether the lock detector's activity gate was open."""

    last = None

    def __init__(self, samples, detection, coarse):
        super().__init__(samples, detection, coarse)
        self.trace = []
        WatchedTracker.last = self

    def update(self, values, timing_active=True, activity=bdm_receiver.LOCK_ACTIVITY_LIMIT):
        if self.after_uw >= 0:
            self.trace.append((self.tau(), self.phase, self.coarse + self.freq, timing_active))
        super().update(values, timing_active, activity)


bdm_receiver.Tracker = WatchedTracker


def draw(rng, pattern, max_depth):
    rate = int(rng.integers(0, 5))
    rs_code = int(rng.integers(0, 2))
    depth = int(rng.integers(1, max_depth + 1))
    limit = 239 if rs_code else 223
    if pattern == "run":
        length = int(rng.integers(32, 201))
        lowest = -(-(length + 2 * RUN_MARGIN) // depth)
        kprime = int(rng.integers(min(lowest, limit), limit + 1))
        sent = [int(value) for value in rng.integers(0, 256, depth * kprime)]
        length = min(length, depth * kprime - 2 * RUN_MARGIN)
        first = int(rng.integers(RUN_MARGIN, depth * kprime - length - RUN_MARGIN + 1))
        sent[first:first + length] = [int(rng.choice([0, 255]))] * length
        data = [[sent[j] for j in range(c, depth * kprime, depth)] for c in range(depth)]
    elif pattern == "random":
        kprime = int(rng.integers(1, limit + 1))
        data = [[int(value) for value in rng.integers(0, 256, kprime)] for _ in range(depth)]
    else:
        kprime = int(rng.integers(1, limit + 1))
        data = [[0 if pattern == "zeros" else 255] * kprime for _ in range(depth)]
    return rate, rs_code, kprime, depth, data


def trial(job):
    """Outcome of one burst, and for a received one the change of the NCO phase against the sent
    carrier from the first symbol after the UW to the last, the residual frequency at the first
    payload symbol and the phase error where the activity gate first closed, in cycles"""
    seed, esn0_db, pattern, max_depth, constant_activity = job
    bdm_receiver.CONSTANT_ACTIVITY = constant_activity
    rng = np.random.default_rng(seed)
    rate, rs_code, kprime, depth, data = draw(rng, pattern, max_depth)
    word = model.header_word(rate, rs_code, kprime, depth, 0)
    codewords = [model.rs_encode(block, 8 if rs_code else 16) for block in data]
    symbols = model.burst_symbols(word, model.crc8(word), 0, codewords, rate)
    amplitude = float(rng.integers(160, 851))
    freq = rng.uniform(-FREQ_LIMIT, FREQ_LIMIT)
    phase = rng.uniform(0.0, 2.0 * np.pi)
    offset = rng.uniform(0.0, 4.0)
    lead = int(rng.integers(16, 65))
    sigma = model.noise_sigma(amplitude, esn0_db)
    signal, t0 = model.render(symbols, lead, 16, freq, phase, offset, amplitude, sigma, rng, before_filter=True)
    rail_i, rail_q = model.quantize(signal)
    threshold = (4.0 * sigma ** 2 + 2.0 * amplitude ** 2) / 2.0
    WatchedTracker.last = None
    report = bdm_receiver.receive(rail_i + 1j * rail_q, threshold, ACQ_BINS, 0, max_depth=8)
    tracker = WatchedTracker.last
    result = dict(status=None if report is None else report["status"])
    if report is None or tracker is None or not tracker.trace:
        return result
    if report["status"] == "ok" and report["bytes"] != [value for block in data for value in block]:
        result["status"] = "wrong"

    # NCO phase against the sent carrier at each tracked instant, unwrapped from the first
    errors = []
    for tau, nco, _, _ in tracker.trace:
        sent = freq * (tau - t0) / 4.0 + phase / (2.0 * math.pi)
        errors.append(sent - nco)
    errors = np.unwrap(2.0 * math.pi * np.array(errors)) / (2.0 * math.pi)
    errors -= errors[0]
    result["final"] = float(errors[-1])
    if model.HEADER_SYMBOLS < len(tracker.trace):
        result["residual"] = tracker.trace[model.HEADER_SYMBOLS][2] - freq
    gates = [index for index, entry in enumerate(tracker.trace) if not entry[3]]
    if gates:
        result["gate_error"] = float(errors[gates[0]])
    return result


def summary(results, label):
    """Bursts whose NCO ended a quarter cycle or more from where it started after the UW, those of
    them that ended without their bytes, all that did, and for the slipped ones the residual
    frequency at the first payload symbol and the phase error where the activity gate closed"""
    slipped = [r for r in results if abs(r.get("final", 0.0)) >= 0.125]
    lost = [r for r in results if r["status"] != "ok"]
    print(f"{label}: {len(results)} bursts, {len(slipped)} slipped a quadrant or more, "
          f"{sum(r['status'] != 'ok' for r in slipped)} of them lost, {len(lost)} lost in all")
    if slipped:
        residual = np.median([abs(r["residual"]) for r in slipped if "residual" in r])
        everyone = np.median([abs(r["residual"]) for r in results if "residual" in r])
        gated = [abs(r["gate_error"]) for r in slipped if "gate_error" in r]
        print(f"  slipped: median residual {residual:.1e} cycle per symbol against {everyone:.1e} for all, "
                f"median error {np.median(gated) if gated else float('nan'):.3f} cycle where the gate closed")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--esn0", type=float, nargs="+", default=[4.0, 6.0, 10.0])
    parser.add_argument("--patterns", nargs="+", default=list(PATTERNS), choices=PATTERNS)
    parser.add_argument("--bursts", type=int, default=500, help="bursts per Es/N0 and pattern")
    parser.add_argument("--max-depth", type=int, default=4)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--processes", type=int, default=4)
    parser.add_argument("--constant-activity", type=int, default=bdm_receiver.CONSTANT_ACTIVITY,
                        help="activity below which the loop takes the track gear, 0 for never")
    args = parser.parse_args()
    with Pool(args.processes) as pool:
        for esn0_db in args.esn0:
            for pattern in args.patterns:
                first = args.seed * 1000003 + 100000 * PATTERNS.index(pattern)
                jobs = [(first + k, esn0_db, pattern, args.max_depth, args.constant_activity)
                        for k in range(args.bursts)]
                results = pool.map(trial, jobs, chunksize=4)
                summary(results, f"{esn0_db:g} dB, {pattern}")


if __name__ == "__main__":
    main()
