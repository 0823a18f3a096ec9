#!/usr/bin/env python3
"""Good bursts behind a failed burst whose payload holds a constant run or is a carrier to its end,
in the floating-point receiver."""
import argparse
import math
import sys
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver

ACQ_BINS = 16
FREQ_LIMIT = 0.04
RATE_SYMBOLS = [2.0, 1.5, 4.0 / 3.0, 1.2, 8.0 / 7.0]


def burst(rate, kprime, depth, data, crc_error):
    codewords = [model.rs_encode(values, 8) for values in data]
    word = model.header_word(rate, 1, kprime, depth, 0)
    crc = model.crc8(word) ^ (1 if crc_error else 0)
    return model.burst_symbols(word, crc, 0, codewords, rate)


def place(symbols, start, freq, phase, amplitude, total):
    lead = int(math.floor(start / 4.0))
    guard = total // 4 - lead - len(symbols)
    signal, t0 = model.render(symbols, lead, guard, freq, phase, start - 4 * lead, amplitude)
    return signal[:total], t0


def trial(job):
    """Whether the good burst gives its ok report with every byte right, whether that report has
    another UW rotation than the one sent, whether its UW came past the last candidate of the link
    that found it, and the draw."""
    seed, case, esn0_db, weaker_db = job
    rng = np.random.default_rng(seed)
    amplitude = float(rng.integers(500, 901) if weaker_db else rng.integers(160, 851))
    good_amplitude = amplitude * 10.0 ** (-weaker_db / 20.0)
    rate = int(rng.integers(0, 5))
    kprime = int(rng.integers(100, 121))
    length = int(rng.choice([8, 16, 24]))
    first = kprime - length if rng.integers(0, 2) else int(rng.integers(0, kprime - length))
    data = [int(value) for value in rng.integers(0, 256, kprime)]
    data[first:first + length] = [int(rng.choice([0, 255]))] * length
    if case == "carrier":
        data = [0] * kprime
    failed = burst(rate, kprime, 1, [data], True)
    good_rate = int(rng.integers(0, 5)) if esn0_db is None or esn0_db >= 8 else 0
    depth = int(rng.integers(1, 5))
    good_kprime = int(rng.integers(1, 20))
    good_data = [[int(value) for value in rng.integers(0, 256, good_kprime)] for _ in range(depth)]
    good = burst(good_rate, good_kprime, depth, good_data, False)

    # The good burst follows at the minimum guard, on the same carrier with continuous phase or not
    failed_start = 400 + rng.uniform(0, 4)
    good_start = failed_start + 4 * (len(failed) + 8) + rng.uniform(0, 4)
    total = 4 * (int(math.ceil(good_start / 4)) + len(good) + 400)
    freq = rng.uniform(-FREQ_LIMIT, FREQ_LIMIT)
    phase = rng.uniform(0, 2 * np.pi)
    same = bool(rng.integers(0, 2))
    signal, failed_t0 = place(failed, failed_start, freq, phase, amplitude, total)
    good_freq = freq if same else rng.uniform(-FREQ_LIMIT, FREQ_LIMIT)
    # A weaker good burst comes up to 2 FFT bins from the failed carrier and 0 to 60 symbols
    # past the minimum guard
    if weaker_db and not same:
        good_freq = freq + rng.uniform(-2.0, 2.0) / bdm_receiver.FFT_POINTS
    if weaker_db:
        good_start += 4 * int(rng.integers(0, 61))
    good_phase = phase + 2 * math.pi * freq * (good_start - failed_t0) / 4.0 if same else rng.uniform(0, 2 * np.pi)
    signal = signal + place(good, good_start, good_freq, good_phase, good_amplitude, total)[0]
    if esn0_db is not None:
        sigma = model.noise_sigma(good_amplitude, esn0_db)
        taps = model.root_raised_cosine_taps()
        white = sigma * (rng.standard_normal(total + len(taps)) + 1j * rng.standard_normal(total + len(taps)))
        signal = signal + np.convolve(white, taps, mode="valid")[:total]
    rail_i, rail_q = model.quantize(signal)

    # A window that opens on the run, or the failed burst's own detection and the chain after it
    window = None
    if case == "window":
        run_symbol = model.PREAMBLE_SYMBOLS + model.UW_SYMBOLS + model.HEADER_SYMBOLS + \
            int(8 * first * RATE_SYMBOLS[rate] / 2)
        opening = int(failed_start + 4 * (run_symbol + rng.integers(0, 4 * length)))
        window = (opening - opening % 4, total)
    reports = bdm_receiver.receive_all(rail_i + 1j * rail_q, 0.6 * 2 * good_amplitude ** 2, ACQ_BINS, 0, 4, window=window)
    sent = [value for codeword in good_data for value in codeword]
    ok = [r for r in reports if r["status"] == "ok" and r["bytes"] == sent]
    if len(ok) != 1:
        return False, False, False, (seed, rate, length, same, good_rate)
    visit = (ok[0]["toa"] / 16.0 - ok[0]["detection"] - bdm_receiver.TRACK_START) / 4.0
    return True, ok[0]["rotation"] != 0, visit > bdm_receiver.LAST_VISIT, (seed, rate, length, same, good_rate)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=["chain", "window", "carrier"], default="chain",
                        help="run reached by the chain, window opening on the run, or carrier payload")
    parser.add_argument("--draws", type=int, default=200)
    parser.add_argument("--weaker", type=float, default=0.0,
                        help="good burst this many dB below the failed one, which is then at 500 to 900 LSB")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--processes", type=int, default=3)
    args = parser.parse_args()
    for esn0_db in (None, 10.0, 4.0):
        jobs = [(args.seed * 100000 + n, args.case, esn0_db, args.weaker) for n in range(args.draws)]
        with Pool(args.processes) as pool:
            results = pool.map(trial, jobs)
        lost = [draw for good, _, _, draw in results if not good]
        turned = sum(1 for _, wrong, _, _ in results if wrong)
        held = sum(1 for _, _, late, _ in results if late)
        held_turned = sum(1 for _, wrong, late, _ in results if wrong and late)
        label = "noise-free" if esn0_db is None else f"{esn0_db:.0f} dB"
        print(f"{args.case}, {label}: {len(lost)} of {len(results)} good bursts lost, "
              f"{turned} decoded with another UW rotation than the one sent (0), "
              f"{held} found past a link's last candidate and {held_turned} of those turned")
        for seed, rate, length, same, good_rate in lost:
            print(f"  seed {seed}: failed rate {model.RATE_LABEL[rate]}, run of {length} bytes, "
                  f"{'same' if same else 'other'} carrier, good rate {model.RATE_LABEL[good_rate]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
