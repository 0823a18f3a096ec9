#!/usr/bin/env python3
"""Cases of rotation_early_link: a window opens on the payload of an undetected burst A, so the
link tracks the next burst B from 8 to 20 symbols into its preamble, at 6 dB with a UW rotation."""
import argparse
import math
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver as receiver
import coarse_window

# Any coarse error that the acquisition range passes will do here
coarse_window.LOWEST_ERROR = 0.0
coarse_window.NOISY_DRAWS = 4
LEVEL_QDB = coarse_window.NOISY_QDB
GUARD = coarse_window.GUARD
TAIL = 48
MAX_DEPTH = 4
TOA_WINDOW = 256.0
NOISE_TAPS = model.root_raised_cosine_taps()
MASK = (1 << 64) - 1


class Noise:
    """The testbench's noise generator, an xorshift64* whose Gaussian takes the logarithm of its
    first uniform and the cosine of its second"""

    def __init__(self, key):
        self.state = (key * 0x9E3779B97F4A7C15 + 0x2545F4914F6CDD1D) & MASK or 1

    def next(self):
        state = self.state
        state ^= state >> 12
        state ^= (state << 25) & MASK
        state ^= state >> 27
        self.state = state
        return (state * 0x2545F4914F6CDD1D) & MASK

    def uniform(self):
        return ((self.next() >> 11) + 0.5) / 9007199254740992.0

    def gaussian(self):
        radius = math.sqrt(-2.0 * math.log(self.uniform()))
        return radius * math.cos(2.0 * math.pi * self.uniform())


def render(symbols, lead, guard, burst, rotation, sigma, key):
    """Samples of one burst as the testbench's channel model gives them, with the UW and
    everything after it turned by j^rotation and the noise from the testbench's generator"""
    values = np.array([complex(1 - 2 * i, 1 - 2 * q) for i, q in symbols])
    total = 4 * (lead + len(values) + guard)
    offset = (burst["timing"] + 0.5) / 1024.0
    t0 = 4.0 * lead + offset
    signal = model.turned_pulses(values, lead, total, offset, rotation)
    theta = 2.0 * math.pi * burst["freq"] * 1e-6 * (np.arange(total) - t0) / 4.0
    signal = burst["amplitude"] * signal * np.exp(1j * (theta + 2.0 * math.pi * burst["phase"] / 360000.0))
    if sigma > 0.0:
        noise = Noise(key)
        white = np.array([sigma * noise.gaussian() for _ in range(2 * (total + len(NOISE_TAPS)))])
        coloured = np.correlate(white[0::2] + 1j * white[1::2], NOISE_TAPS, mode="valid")[:total]
        signal = signal + coloured
    rail_i, rail_q = model.quantize(signal)
    return rail_i + 1j * rail_q, t0


def sigma_of(amplitude, level_qdb):
    return amplitude / math.sqrt(10.0 ** (level_qdb / 40.0))


class Case:

    def __init__(self, index, seed):
        rng = np.random.default_rng([seed, index])
        self.index = index
        self.base, self.open_at, self.result, _ = coarse_window.drawn(rng, True)
        self.rotation = int(rng.integers(0, 4))
        self.a_key = int(rng.integers(1, 1 << 62))
        self.b_key = int(rng.integers(1, 1 << 62))
        b = self.base.b
        b["spare"] = int(rng.integers(0, 1 << 17))
        self.data = [[int(v) for v in rng.integers(0, 256, b["kprime"])] for _ in range(b["depth"])]

    def samples(self):
        """The case's samples as the testbench sends them, up to the end of B's guard, then
        silence. A's noise matches B's through its own Es/N0 in 0.25 dB."""
        a, b, uw = self.base.a, self.base.b, self.base.uw
        a_qdb = max(0, LEVEL_QDB + int(math.floor(80.0 * math.log10(a["amplitude"] / b["amplitude"]) + 0.5)))
        first, _ = render(self.base.a_symbols, a["lead"], GUARD, a, 0, sigma_of(a["amplitude"], a_qdb), self.a_key)
        word = model.header_word(b["rate"], b["rs"], b["kprime"], b["depth"], b["spare"])
        t = 16 if b["rs"] == 0 else 8
        codewords = [model.rs_encode(block, t) for block in self.data]
        symbols = model.burst_symbols(word, model.crc8(word), uw, codewords, b["rate"])
        second, t0 = render(symbols, 0, GUARD, b, self.rotation, sigma_of(b["amplitude"], LEVEL_QDB), self.b_key)
        self.toa = 16.0 * (len(first) + t0 + 4 * model.UW_LAST_SYMBOL)
        return np.concatenate([first, second, np.zeros(4 * TAIL)])

    def receive(self):
        """B's report in the floating-point receiver on the samples sent, with its rotation, and
        the symbol of B's preamble at which the link's tracking began"""
        samples = self.samples()
        reports = receiver.receive_all(samples, self.base.threshold, coarse_window.ACQ_BINS, self.base.uw,
                                       MAX_DEPTH, window=(self.open_at, None))
        near = [r for r in reports if abs(r["toa"] - self.toa) <= TOA_WINDOW]
        if not near:
            return None
        report = near[0]
        sent = [value for block in self.data for value in block]
        status = report["status"] if report["status"] != "ok" or report["bytes"] == sent else "bad payload"
        return dict(rotation=report["rotation"], peak=report["peak_rotation"], status=status, x=self.base.x(report["detection"]),
                    esn0=report.get("esn0", 0.0))

    def line(self, index):
        b = self.base.b
        data = "".join(f"{value:02x}" for block in self.data for value in block)
        return (f"{coarse_window.line(index, self.base, self.open_at, self.result)} {self.rotation} "
                f"{self.a_key:x} {self.b_key:x} {b['spare']} {data}")


def make_case(job):
    seed, index = job
    case = Case(index, seed)
    return case, case.receive()


def describe(case, outcome):
    b = case.base.b
    text = (f"draw {case.index}: x {case.base.x(case.open_at):.2f}, coarse error {case.result[0]:+.2f} bins, "
            f"B rate {b['rate']} k' {b['kprime']} I {b['depth']} f {b['freq']} ppm, UW {case.base.uw}, "
            f"rotation {case.rotation}")
    if outcome is None:
        return text + ", receiver: no report"
    return (text + f", receiver: {outcome['status']}, rotation {outcome['rotation']}, tracked from "
            f"{outcome['x']:.2f}, UW peak in quadrant {outcome['peak']}, Es/N0 {outcome['esn0']:.2f} dB")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--draws", type=int, default=480, help="cases drawn")
    parser.add_argument("--cases", type=int, default=64, help="cases kept")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--out", default="../tests/cases/rotation_early_link.txt")
    args = parser.parse_args()
    with Pool(args.jobs) as pool:
        drawn = pool.map(make_case, [(args.seed, index) for index in range(args.draws)], chunksize=2)

    # Only draws whose report comes from the link at open_at are kept. With noise the peak test of
    # that link can fail, and B is then found on time by the next detection. Cases whose UW peak
    # the NCO has turned into another quadrant come first, so that the short form takes them.
    early = [(case, outcome) for case, outcome in drawn
             if outcome is not None and outcome["x"] <= coarse_window.LAST_X + 0.5]
    missed = [(case, outcome) for case, outcome in early if outcome["peak"] != case.rotation]
    others = [(case, outcome) for case, outcome in early if outcome["peak"] == case.rotation]
    kept = (missed + others)[:args.cases]
    lines = [f"# Generated by dv/model/rotation_early_link.py --draws {args.draws} --cases {args.cases} --seed {args.seed}",
             f"# {len(early)} of the {args.draws} draws are reported from the link at open_at in the "
             f"floating-point receiver, and on {len(missed)} of them, which come first, the UW peak lies in "
             f"another quadrant than the rotation sent",
             "# case, B's Es/N0 in 0.25 dB, CH_THRESHOLD, UW, open_at,"
             " A: lead, timing, amplitude, offset, phase, rate, RS code, k', I, spare, CRC bit, data,"
             " B: timing, amplitude, offset, phase, rate, RS code, k', I,"
             " then x, coarse error in bins noise-free, the share of noisy draws in range,"
             " B's rotation, the noise keys of A and B, B's spare bits and data"]
    for index, (case, outcome) in enumerate(kept):
        lines.append(f"# case {index}, {describe(case, outcome)}")
        lines.append(case.line(index))
        print(f"case {index}, {describe(case, outcome)}", flush=True)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(early)} of {args.draws} draws reported from the early link, {len(missed)} of them with the UW "
          f"peak in another quadrant, {sum(o['rotation'] != c.rotation for c, o in early)} with another rotation")


if __name__ == "__main__":
    main()
