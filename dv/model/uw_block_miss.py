#!/usr/bin/env python3
"""Cases of uw_block_miss: a scheduled window opens on the payload of an undetected burst A a few
symbols before the next burst B, and its first detection takes a coarse frequency 5 to 7 bins
away from B's carrier."""
import argparse
from multiprocessing import Pool

import numpy as np

import coarse_window as placement

# The window and acquisition rules are those of coarse_window, with the range of the coarse error
# and of x narrowed to the placements that turn B's first search blocks into data blocks
placement.LOWEST_ERROR = 5.0
placement.HIGHEST_ERROR = 7.0
placement.FIRST_X = 8.0
placement.LAST_X = 14.0
placement.NOISY_QDB = 40
placement.NOISY_SHARE = 0.75


def make_case(job):
    seed, index = job
    rng = np.random.default_rng([seed, index])
    case, open_at, result, tries = placement.drawn(rng, index % 2 == 1)
    return placement.line(index, case, open_at, result), (f"case {index}: x {case.x(open_at):.2f}, "
                                                          f"error {result[0]:+.2f} bins, noisy share "
                                                          f"{result[1]:.2f}, {tries} draws")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", type=int, default=16)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--out", default="../tests/cases/uw_block_miss.txt")
    args = parser.parse_args()
    lines = [f"# Written by dv/model/uw_block_miss.py --cases {args.cases} --seed {args.seed}",
             "# case, B's Es/N0 in 0.25 dB (-1 noise-free), CH_THRESHOLD, UW, open_at,"
             " A: lead, timing, amplitude, offset, phase, rate, RS code, k', I, spare, CRC bit, data,"
             " B: timing, amplitude, offset, phase, rate, RS code, k', I,"
             " then x, coarse error in bins noise-free and the share of noisy draws in range"]
    with Pool(args.jobs) as pool:
        for text, summary in pool.imap(make_case, [(args.seed, index) for index in range(args.cases)]):
            lines.append(text)
            print(summary, flush=True)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
