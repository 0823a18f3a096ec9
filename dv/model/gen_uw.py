#!/usr/bin/env python3
"""Search for the four unique-word patterns and print them as SystemVerilog constants."""
import numpy as np

UW_SYMBOLS = 64
HALF = 2 * UW_SYMBOLS
PREAMBLE = 2 * 300


def worst_sidelobe(half_stream):
    # Interleaved half-symbol stream I0 Q0 I1 Q1 ... after a constant preamble.
    rx = np.concatenate([np.ones(PREAMBLE), half_stream, np.zeros(HALF)])
    rail = np.where(np.arange(HALF) % 2 == 0, 1.0, -1.0)
    worst = 0.0
    for start in range(PREAMBLE - HALF, PREAMBLE + HALF):
        window = rx[start:start + HALF]
        plain = abs(np.dot(window, half_stream))
        alternate = abs(np.dot(window, half_stream * rail))
        if start == PREAMBLE:
            worst = max(worst, alternate)
        else:
            worst = max(worst, plain, alternate)
    return worst


def main():
    rng = np.random.default_rng(20261220)
    found = []
    for _ in range(6000):
        candidate = rng.choice([-1.0, 1.0], HALF)
        if abs(candidate.sum()) > 2:
            continue
        found.append((worst_sidelobe(candidate), candidate))
    found.sort(key=lambda item: item[0])
    for index, (sidelobe, pattern) in enumerate(found[:4]):
        bits = ''.join('1' if value < 0 else '0' for value in pattern)
        print(f"  // UW {index}: worst sidelobe {int(sidelobe)} of {HALF}")
        print(f"  128'h{int(bits, 2):032x}" + (',' if index < 3 else ''))


if __name__ == '__main__':
    main()
