#!/usr/bin/env python3
"""Largest A/M of a UW search block that lies inside the UW, and the blocks that begin before the
UW and can read as data, for the early UW miss."""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
import bdm_model  # noqa: E402
import bdm_receiver  # noqa: E402

BLOCK_SYMBOLS = 16
UW_SYMBOLS = 64
BEFORE = 40
AFTER = 24
# Soft decisions as the demodulator scales them, the nominal chip at 4 for a level scale of 1
LEVEL_SCALES = (0.4, 0.5, 0.6, 0.7, 0.8, 0.9, 1.0, 1.1, 1.2)


def instants(uw_select, rotation, header, offset):
    """Noise-free baseband at the I and the Q instant of tracked symbols -BEFORE to UW_SYMBOLS +
    AFTER - 1, counted from the first UW chip, with the UW and everything after it turned by
    j^rotation against the preamble. offset is the tracked instant's distance from the chip
    instant in symbols."""
    a, b = bdm_receiver.uw_bits(uw_select)
    preamble = np.full(BEFORE, 1.0 + 1.0j)
    after = np.concatenate([a + 1j * b, header])
    symbols = np.arange(-BEFORE, UW_SYMBOLS + AFTER)

    def baseband(chips, first, shift):
        t = symbols[:, None] + offset + shift - (np.arange(len(chips)) + first)[None, :]
        return ((bdm_model.raised_cosine(t) * chips.real).sum(axis=1) +
                1j * (bdm_model.raised_cosine(t - 0.5) * chips.imag).sum(axis=1))

    turn = 1j ** rotation
    return (baseband(preamble, -BEFORE, 0.0) + turn * baseband(after, 0, 0.0),
            baseband(preamble, -BEFORE, 0.5) + turn * baseband(after, 0, 0.5))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--freq-limit', type=float, default=0.06, help='cycles per symbol')
    parser.add_argument('--freq-steps', type=int, default=121)
    parser.add_argument('--phases', type=int, default=32)
    parser.add_argument('--offsets', type=int, default=16)
    parser.add_argument('--headers', type=int, default=4)
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    freqs = np.linspace(-args.freq_limit, args.freq_limit, args.freq_steps)
    phases = np.arange(args.phases) / args.phases
    starts = np.arange(1 - BLOCK_SYMBOLS, UW_SYMBOLS - BLOCK_SYMBOLS + 1)
    worst = np.zeros((len(starts), len(freqs)))
    lowest = np.ones((len(starts), len(freqs)))
    symbols = np.arange(-BEFORE, UW_SYMBOLS + AFTER)
    turn = np.exp(2j * math.pi * (freqs[:, None, None] * symbols + phases[:, None]))
    half_turn = np.exp(1j * math.pi * freqs)[:, None, None]

    # Every pattern, rotation, timing offset, residual frequency and phase, and level scale
    for uw_select in range(4):
        for rotation in range(4):
            for _ in range(args.headers):
                header = ((1 - 2 * rng.integers(0, 2, AFTER)) +
                          1j * (1 - 2 * rng.integers(0, 2, AFTER)))
                for offset in np.arange(args.offsets) / args.offsets - 0.5:
                    at_i, at_q = instants(uw_select, rotation, header, offset)
                    rail_i = (at_i * turn).real
                    rail_q = (at_q * half_turn * turn).imag
                    for scale in LEVEL_SCALES:
                        soft_i = np.clip(np.floor(4.0 * rail_i / scale + 0.5), -7, 7)
                        soft_q = np.clip(np.floor(4.0 * rail_q / scale + 0.5), -7, 7)
                        for index, start in enumerate(starts):
                            block = slice(BEFORE + start, BEFORE + start + BLOCK_SYMBOLS)
                            spread = (np.abs(soft_i[:, :, block].sum(axis=2)) +
                                      np.abs(soft_q[:, :, block].sum(axis=2)))
                            magnitude = (np.abs(soft_i[:, :, block]) +
                                         np.abs(soft_q[:, :, block])).sum(axis=2)
                            ratio = np.where(magnitude > 0, spread / np.maximum(magnitude, 1), 0.0)
                            worst[index] = np.maximum(worst[index], ratio.max(axis=1))
                            lowest[index] = np.minimum(lowest[index], ratio.min(axis=1))

    # Fold the frequency onto its magnitude
    inside = starts >= 0
    by_freq = np.maximum(worst, worst[:, ::-1])[inside].max(axis=0)[len(freqs) // 2:]
    magnitudes = freqs[len(freqs) // 2:]
    slow = np.abs(freqs) < 0.01 + 1e-9
    carrier = magnitudes[by_freq >= 0.75]
    print('|f| (cycle per symbol), largest A/M of a block inside the UW')
    for magnitude, ratio in zip(magnitudes, by_freq):
        print('%.4f %.3f' % (magnitude, ratio))
    print('Below 0.01 cycle per symbol: largest A/M %.3f' % by_freq[magnitudes < 0.01 + 1e-9].max())
    before = lowest[:, slow].min(axis=1)
    data = [start for start, low in zip(starts, before) if start < 0 and 2 * low < 1]
    print('Below 0.01 cycle per symbol the first block that can read as data begins %d symbols '
          'before the UW, so it holds %d UW chips' % (-data[0], BLOCK_SYMBOLS + data[0]))
    if len(carrier):
        print('A carrier block (A/M of 3/4 or more) is first possible at %.4f cycle per symbol'
              % carrier[0])
    else:
        print('No carrier block up to %.4f cycle per symbol' % magnitudes[-1])


if __name__ == '__main__':
    main()
