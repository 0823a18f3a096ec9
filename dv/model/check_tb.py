#!/usr/bin/env python3
"""Cross-check the testbench's transmitter and channelizer against the NumPy model."""
import argparse
import os
import sys

import numpy as np

import bdm_model as model


def bits_to_pairs(text):
    return [(int(text[2 * k]), int(text[2 * k + 1])) for k in range(len(text) // 2)]


def check_bursts(path):
    failures = 0
    count = 0
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            burst, rate, rs_code, kprime, depth, spare, uw, word, crc, data, symbols = fields
            burst, rate, rs_code, kprime, depth, spare, uw = map(int, (burst, rate, rs_code, kprime, depth, spare, uw))
            word, crc = int(word, 16), int(crc, 16)
            t = 16 if rs_code == 0 else 8
            payload = list(bytes.fromhex(data))
            blocks = [payload[c * kprime:(c + 1) * kprime] for c in range(depth)]
            expected_word = model.header_word(rate, rs_code, kprime, depth, spare)
            faulty = burst % 5 == 4
            header_ok = (word == expected_word or faulty) and (
                crc == model.crc8(word) or (faulty and bin(crc ^ model.crc8(word)).count("1") == 1))
            codewords = [model.rs_encode(block, t) for block in blocks]
            expected = model.burst_symbols(word, crc, uw, codewords, rate)
            if not header_ok or bits_to_pairs(symbols) != expected:
                failures += 1
                print(f"burst {burst}: rate {rate} rs {rs_code} k' {kprime} I {depth} symbols differ from the model")
            count += 1
    return count, failures


def read_samples(text):
    words = np.array([int(text[8 * n:8 * n + 8], 16) for n in range(len(text) // 8)], dtype=np.int64)
    rail_i = words & 0xFFF
    rail_q = (words >> 16) & 0xFFF
    rail_i = np.where(rail_i >= 2048, rail_i - 4096, rail_i)
    rail_q = np.where(rail_q >= 2048, rail_q - 4096, rail_q)
    return rail_i, rail_q


def parse_header(line):
    fields = line.split()
    lead, guard, freq, phase, timing, amplitude, quiet, esn0 = map(int, fields[:8])
    return dict(lead=lead, guard=guard, freq=freq * 1e-6, phase=2 * np.pi * phase / 360000.0,
                offset=(timing + 0.5) / 1024.0, amplitude=amplitude, quiet=quiet, esn0=esn0 / 4.0,
                toa=float(fields[8]), last=int(fields[9]), symbols=bits_to_pairs(fields[10]))


def check_samples(path, before_filter=False):
    failures = 0
    count = 0
    with open(path) as handle:
        lines = [line for line in handle if line.strip()]
    for index in range(0, len(lines), 2):
        burst = parse_header(lines[index])
        rail_i, rail_q = read_samples(lines[index + 1].strip())
        signal, t0 = model.render(burst["symbols"], burst["lead"], burst["guard"], burst["freq"], burst["phase"],
                                  burst["offset"], burst["amplitude"], before_filter=before_filter)
        model_i, model_q = model.quantize(signal)
        worst = max(np.max(np.abs(model_i - rail_i)), np.max(np.abs(model_q - rail_q)))
        first = 1000 * (index // 2)
        toa = 16.0 * (first + t0 + 4 * model.UW_LAST_SYMBOL)
        last = first + int(np.floor(t0 + 4 * (len(burst["symbols"]) - 1) + 2 + 0.5))
        if worst > 1 or abs(toa - burst["toa"]) > 1e-3 or last != burst["last"]:
            failures += 1
            print(f"samples {count}: worst difference {worst} LSB, TOA {burst['toa']} against {toa}, "
                  f"last sample {burst['last']} against {last}")
        count += 1
    return count, failures


def check_noise(path):
    with open(path) as handle:
        lines = [line for line in handle if line.strip()]
    lags = np.arange(5)
    wanted = model.raised_cosine(lags / 4.0)
    pooled = np.zeros(len(lags))
    samples = 0
    for index in range(0, len(lines), 3):
        burst = parse_header(lines[index])
        noisy_i, noisy_q = read_samples(lines[index + 1].strip())
        quiet_i, quiet_q = read_samples(lines[index + 2].strip())
        sigma = model.noise_sigma(burst["amplitude"], burst["esn0"])
        for rail in (noisy_i - quiet_i, noisy_q - quiet_q):
            rail = rail / sigma
            for lag in lags:
                pooled[lag] += np.sum(rail[:len(rail) - lag] * rail[lag:])
            samples += len(rail)
    measured = pooled / samples
    error = np.max(np.abs(measured - wanted))
    print(f"{os.path.basename(path)}: noise autocorrelation at lags 0..4 samples: {np.round(measured, 3)}, "
          f"raised cosine {np.round(wanted, 3)}")
    return samples, int(error > 0.04)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("directory")
    args = parser.parse_args()
    results = [
        ("bursts", check_bursts(os.path.join(args.directory, "bursts.txt"))),
        ("samples", check_samples(os.path.join(args.directory, "samples.txt"))),
        ("noise", check_noise(os.path.join(args.directory, "noise.txt"))),
        ("filtered samples", check_samples(os.path.join(args.directory, "filtered_samples.txt"), True)),
        ("filtered noise", check_noise(os.path.join(args.directory, "filtered_noise.txt"))),
    ]
    failures = [f"{name} {bad}/{count}" for name, (count, bad) in results if bad or count == 0]
    summary = ", ".join(f"{count} {name}" for name, (count, _) in results)
    if failures:
        print(f"FAIL tb model: {', '.join(failures)}")
        return 1
    print(f"PASS tb model: {summary} agree with the NumPy model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
