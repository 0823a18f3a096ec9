#!/usr/bin/env python3
"""Seed taps and filter loss of the Es/N0 equalizer against the loop frequency, printed as the
SystemVerilog tables of sw_esn0_moments.sv (seed) and sw_esn0.sv (loss)."""
import argparse

import numpy as np

ROLLOFF = 0.35
SPAN = 12
OVERSAMPLE = 64
ENTRIES = 32
STEP = 1.0 / 128.0
TAP_FRACTION = 10
LOSS_FRACTION = 6


def root_raised_cosine(t):
    b = ROLLOFF
    taps = np.empty_like(t)
    for index, value in enumerate(t):
        if value == 0.0:
            taps[index] = 1.0 - b + 4.0 * b / np.pi
        elif abs(abs(4.0 * b * value) - 1.0) < 1e-12:
            taps[index] = b / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * b))
                                            + (1 - 2 / np.pi) * np.cos(np.pi / (4 * b)))
        else:
            taps[index] = ((np.sin(np.pi * value * (1 - b)) + 4 * b * value * np.cos(np.pi * value * (1 + b)))
                           / (np.pi * value * (1 - (4 * b * value) ** 2)))
    return taps


def pulse(freq):
    """The pulse at the decision sample, q(t) = exp(-j 2 pi f t) (g exp(j 2 pi f t) * g)(t),
    with t in symbols and q(0) = 1 at zero offset."""
    t = np.arange(-SPAN * OVERSAMPLE, SPAN * OVERSAMPLE + 1) / OVERSAMPLE
    g = root_raised_cosine(t)
    g /= np.sqrt(np.sum(g ** 2) / OVERSAMPLE)
    full = np.convolve(g * np.exp(2j * np.pi * freq * t), g) / OVERSAMPLE
    times = np.arange(-2 * SPAN * OVERSAMPLE, 2 * SPAN * OVERSAMPLE + 1) / OVERSAMPLE
    shaped = np.exp(-2j * np.pi * freq * times) * full
    return lambda at: shaped[int(round((at + 2 * SPAN) * OVERSAMPLE))]


def weights(freq):
    """Taps 3 to 0 (the other rail's chips 0.5 to 3.5 symbols before the sample) and 9 and 8 (the
    own rail's symbols 1 and 2 before it) in units of the amplitude |I| + |Q| of the preamble,
    and the filter loss in dB that remains after the twelve taps."""
    q = pulse(freq)
    level = 2.0 * sum(q(n).real for n in range(-SPAN, SPAN + 1))
    cross = [-q(c + 0.5).imag for c in range(4)]
    own = [q(d).real for d in (1, 2)]
    captured = q(0).real ** 2 + 2.0 * sum(w ** 2 for w in cross + own)
    return [w / level for w in cross + own], -10.0 * np.log10(captured)


def literal(width, value):
    return f"{width}'({value})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("table", choices=("seed", "loss"))
    args = parser.parse_args()
    rows = []
    for index in range(ENTRIES):
        taps, loss = weights((index + 0.5) * STEP)
        rows.append(([int(round(w * 2 ** TAP_FRACTION)) for w in taps],
                     int(round(loss / (10.0 * np.log10(2.0)) * 2 ** LOSS_FRACTION))))
    if args.table == "seed":
        print("  localparam logic signed [SeedWidth-1:0] SeedTable[OffsetEntries][SeedTerms] = '{")
        print(",\n".join("      '{" + ", ".join(literal("SeedWidth", w) for w in taps[:3]) + ",\n        "
                         + ", ".join(literal("SeedWidth", w) for w in taps[3:]) + "}" for taps, _ in rows))
    else:
        print("  localparam logic [LossWidth-1:0] LossTable[OffsetEntries] = '{")
        print(",\n".join(f"      {literal('LossWidth', loss)}" for _, loss in rows))
    print("  };")


if __name__ == "__main__":
    main()
