#!/usr/bin/env python3
"""Cases of carrier_handover: a hdr_fail burst whose payload is a carrier to its end, and a good
burst behind it at the minimum guard on a carrier 0 to 4 FFT bins away."""
import argparse
import math
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver as receiver

ACQ_BINS = 16
GUARD = 8
TAIL = 48
OFFSET_LIMIT = 40000
NOISY_QDB = 40
DIFFERENCES = [-4.0, -3.5, -3.0, -2.5, -2.0, -1.5, -1.0, 1.0, 1.5, 2.0, 2.5, 3.0, 3.5, 4.0, 0.0, 0.0]

# Tracked symbol of the link on the failed payload at which the good preamble begins. The link is
# taken where search resumes after the header, one sample past the I-rail instant of the first
# payload symbol, and tracks symbol k from there plus 544 + 4 k.
FIRST_SYMBOL = 360
LAST_SYMBOL = 760


def payload_symbols(rate, rs_code, kprime, depth):
    t = 16 if rs_code == 0 else 8
    return receiver.payload_symbols(rate, 8 * depth * (kprime + 2 * t) + 6)[1]


def draw_failed(rng):
    """Code of the failed burst with a payload that brings the good preamble to a tracked symbol
    of the link from FIRST_SYMBOL to LAST_SYMBOL"""
    wanted = int(rng.integers(FIRST_SYMBOL, LAST_SYMBOL + 1))
    while True:
        rate = int(rng.integers(0, 5))
        rs_code = int(rng.integers(0, 2))
        depth = int(rng.integers(1, 5))
        limit = 223 if rs_code == 0 else 239
        lengths = [(abs(payload_symbols(rate, rs_code, k, depth) - wanted - 128), k) for k in range(1, limit + 1)]
        error, kprime = min(lengths)
        if error <= 16:
            return dict(rate=rate, rs=rs_code, kprime=kprime, depth=depth)


def symbols_of(burst, uw, crc_bit=-1, data=None):
    t = 16 if burst["rs"] == 0 else 8
    data = data or [[0] * burst["kprime"] for _ in range(burst["depth"])]
    codewords = [model.rs_encode(block, t) for block in data]
    word = model.header_word(burst["rate"], burst["rs"], burst["kprime"], burst["depth"], burst.get("spare", 0))
    crc = model.crc8(word)
    if crc_bit >= 0:
        crc ^= 1 << crc_bit
    return model.burst_symbols(word, crc, uw, codewords, burst["rate"])


class Case:

    def __init__(self, index, seed, difference):
        rng = np.random.default_rng([seed, index])
        self.index = index
        self.level = NOISY_QDB if index % 2 else -1
        self.uw = int(rng.integers(0, 4))
        self.difference = difference
        amplitude = int(rng.integers(160, 801))
        self.a = draw_failed(rng)
        self.a.update(lead=int(rng.integers(16, 65)), timing=int(rng.integers(0, 4096)), amplitude=amplitude,
                      freq=int(rng.integers(-OFFSET_LIMIT, OFFSET_LIMIT + 1)), phase=int(rng.integers(0, 360000)),
                      spare=int(rng.integers(0, 1 << 17)), crc_bit=int(rng.integers(0, 8)))
        self.b = dict(timing=int(rng.integers(0, 4096)), amplitude=amplitude + int(rng.integers(0, amplitude // 8 + 1)),
                      freq=self.a["freq"] + int(round(difference * 1e6 / receiver.FFT_POINTS)),
                      phase=int(rng.integers(0, 360000)), rate=int(rng.integers(0, 5)), rs=int(rng.integers(0, 2)),
                      kprime=int(rng.integers(1, 17)), depth=int(rng.integers(1, 5)),
                      spare=int(rng.integers(0, 1 << 17)))
        self.data = [[int(v) for v in rng.integers(0, 256, self.b["kprime"])] for _ in range(self.b["depth"])]
        self.a_symbols = symbols_of(self.a, self.uw, self.a["crc_bit"])
        self.b_symbols = symbols_of(self.b, self.uw, data=self.data)

    def sigma(self, burst):
        return model.noise_sigma(burst["amplitude"], self.level / 4.0) if self.level >= 0 else 0.0

    def threshold(self):
        """Midway between the larger noise power and the smaller preamble power, as the testbench
        sets CH_THRESHOLD"""
        noise = max(2.0 * self.sigma(burst) ** 2 for burst in (self.a, self.b))
        preamble = min(2.0 * burst["amplitude"] ** 2 + 2.0 * self.sigma(burst) ** 2 for burst in (self.a, self.b))
        return int(round((noise + preamble) / 2.0))

    def placement(self):
        """Samples of the good preamble's first I-rail instant and of the link on the payload"""
        a_start = (self.a["timing"] + 0.5) / 1024.0 + 4 * self.a["lead"]
        b_start = 4 * (self.a["lead"] + len(self.a_symbols) + GUARD) + (self.b["timing"] + 0.5) / 1024.0
        header_end = model.PREAMBLE_SYMBOLS + model.UW_SYMBOLS + model.HEADER_SYMBOLS
        link = math.floor(a_start + 4 * header_end) + 1
        return b_start, link

    def planned_symbol(self):
        b_start, link = self.placement()
        return (b_start - link - receiver.TRACK_START - 2) / 4.0

    def samples(self, rng=None):
        parts = []
        for burst, symbols, lead, guard in ((self.a, self.a_symbols, self.a["lead"], GUARD),
                                            (self.b, self.b_symbols, 0, GUARD + TAIL)):
            signal, _ = model.render(symbols, lead, guard, burst["freq"] * 1e-6, 2.0 * math.pi * burst["phase"] / 360000.0,
                                     (burst["timing"] + 0.5) / 1024.0, burst["amplitude"],
                                     self.sigma(burst) if rng else 0.0, rng)
            rail_i, rail_q = model.quantize(signal)
            parts.append(rail_i + 1j * rail_q)
        return np.concatenate(parts)

    def outcome(self, rng=None):
        """The good burst's outcome in the floating-point receiver, and the tracked symbols on
        which its UW searches ended"""
        misses = []
        reports = receiver.receive_all(self.samples(rng), self.threshold(), ACQ_BINS, self.uw, 4, misses=misses)
        toa = 16.0 * (4 * (self.a["lead"] + len(self.a_symbols) + GUARD) + (self.b["timing"] + 0.5) / 1024.0
                      + 4 * model.UW_LAST_SYMBOL)
        sent = [value for block in self.data for value in block]
        near = [r for r in reports if abs(r["toa"] - toa) <= 256.0]
        if not near:
            result = "lost"
        elif near[0]["status"] != "ok":
            result = near[0]["status"]
        elif near[0]["bytes"] != sent:
            result = "bad payload"
        else:
            result = f"ok with rotation {near[0]['rotation']}"
        return result, [symbol for _, symbol, _ in misses]

    def line(self, short):
        a, b = self.a, self.b
        data = "".join(f"{value:02x}" for block in self.data for value in block)
        return (f"{self.index} {self.level} {self.uw} {int(short)} {self.threshold()} "
                f"{a['lead']} {a['timing']} {a['amplitude']} {a['freq']} {a['phase']} {a['rate']} {a['rs']} "
                f"{a['kprime']} {a['depth']} {a['spare']} {a['crc_bit']} "
                f"{b['timing']} {b['amplitude']} {b['freq']} {b['phase']} {b['rate']} {b['rs']} {b['kprime']} "
                f"{b['depth']} {b['spare']} {data} {self.difference:.1f} {self.planned_symbol():.1f}")


def make_case(job):
    seed, index, difference, draws = job
    case = Case(index, seed, difference)
    result, ends = case.outcome()
    noisy = ""
    if case.level >= 0 and draws:
        rng = np.random.default_rng([seed, index, 1])
        kept = sum(case.outcome(rng)[0].startswith("ok") for _ in range(draws))
        noisy = f", {kept} of {draws} noisy draws decode"
    return case, (f"case {case.index}: {case.difference:+.1f} bins, failed payload of "
                  f"{payload_symbols(case.a['rate'], case.a['rs'], case.a['kprime'], case.a['depth'])} symbols, "
                  f"good preamble at tracked symbol {case.planned_symbol():.1f}, receiver noise-free: {result}, "
                  f"searches ended on {ends}{noisy}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pairs", type=int, default=16)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--short", default="", help="comma-separated cases that make test runs")
    parser.add_argument("--draws", type=int, default=0, help="noisy draws of the receiver per 10 dB case")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--out", default="../tests/cases/carrier_handover.txt")
    args = parser.parse_args()
    order = np.random.default_rng(args.seed).permutation(len(DIFFERENCES))
    differences = [DIFFERENCES[order[n % len(DIFFERENCES)]] for n in range(args.pairs)]
    short = {int(value) for value in args.short.split(",") if value}
    lines = [f"# Generated by dv/model/carrier_handover.py --pairs {args.pairs} --seed {args.seed}"
             + (f" --short {args.short}" if args.short else ""),
             "# case, Es/N0 in 0.25 dB (-1 noise-free), UW, in make test, CH_THRESHOLD,"
             " failed: lead, timing, amplitude, offset, phase, rate, RS code, k', I, spare, CRC bit,"
             " good: timing, amplitude, offset, phase, rate, RS code, k', I, spare, data,"
             " then the offset difference in FFT bins and the link's tracked symbol at the good preamble"]
    jobs = [(args.seed, index, differences[index], args.draws) for index in range(args.pairs)]
    with Pool(args.jobs) as pool:
        for case, summary in pool.imap(make_case, jobs):
            lines.append(case.line(case.index in short))
            print(summary, flush=True)
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
