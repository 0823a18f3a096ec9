#!/usr/bin/env python3
"""Random CORDIC inputs and their exactly rotated values for the CORDIC unit test."""
import argparse
import pathlib

import numpy as np

ITERATIONS = 14
PHASE_BITS = 18
INPUT_FRACTION = 4  # interpolants carry 2 fraction bits
MAX_MAGNITUDE = 4900.0  # output LSBs, clear of saturation with the gain
RANDOM_VECTORS = 20000


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--channels', type=int, default=8)
    parser.add_argument('--depth', type=int, default=4)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Directed corners first: zero, the axes, and phases on the quadrant boundaries
    values = [0j, 4000 + 0j, -4000 + 0j, 4000j, -4000j, 3000 + 3000j]
    phases = [0, 1 << (PHASE_BITS - 3), 3 << (PHASE_BITS - 3), (1 << PHASE_BITS) - 1,
              1 << (PHASE_BITS - 1), 5 << (PHASE_BITS - 3)]
    inputs = [(v, p) for v in values for p in phases]

    magnitude = MAX_MAGNITUDE * np.sqrt(rng.uniform(0, 1, RANDOM_VECTORS))
    angle = rng.uniform(0, 2 * np.pi, RANDOM_VECTORS)
    random_phases = rng.integers(0, 1 << PHASE_BITS, RANDOM_VECTORS)
    inputs += list(zip(magnitude * np.exp(1j * angle), random_phases))

    gain = np.prod(np.sqrt(1 + 2.0 ** (-2 * np.arange(ITERATIONS))))
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / 'vectors.txt', 'w') as handle:
        handle.write(f'{len(inputs)}\n')
        for value, phase in inputs:
            i_in = int(np.clip(np.round(value.real * INPUT_FRACTION), -32767, 32767))
            q_in = int(np.clip(np.round(value.imag * INPUT_FRACTION), -32767, 32767))
            turned = gain * complex(i_in, q_in) / INPUT_FRACTION * np.exp(
                -2j * np.pi * int(phase) / (1 << PHASE_BITS))
            handle.write(f'{i_in} {q_in} {int(phase)} {turned.real:.6f} {turned.imag:.6f}\n')


if __name__ == '__main__':
    main()
