#!/usr/bin/env python3
"""Fixed late bursts of uw_block_miss: a window opens 87 to 104 symbols into the preamble at 10 dB,
and under the second early-miss case of revision 25baa44 the search ends inside the burst's own UW."""
import argparse
import math
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver as receiver

UW_SELECT = 1
ESN0_QDB = 40
WINDOW_SYMBOLS = 32
TRACK_OFFSET = 546
SPAN = 4 * model.PULSE_SPAN
# Tracked symbols of the first UW chip: symbol 0 or 1 of search block 1 or 2
UW_STARTS = (16, 17, 32, 33)
MASK = (1 << 64) - 1


class Generator:
    """The testbench's noise generator, xorshift64* with Box-Muller, seeded as a case seeds it"""

    def __init__(self, seed):
        self.state = (seed * 0x9E3779B97F4A7C15 + 0x2545F4914F6CDD1D) & MASK
        if self.state == 0:
            self.state = 1

    def next(self):
        self.state ^= self.state >> 12
        self.state ^= (self.state << 25) & MASK
        self.state ^= self.state >> 27
        return (self.state * 0x2545F4914F6CDD1D) & MASK

    def uniform(self):
        return ((self.next() >> 11) + 0.5) / 9007199254740992.0

    def gaussian(self):
        radius = math.sqrt(-2.0 * math.log(self.uniform()))
        return radius * math.cos(2.0 * math.pi * self.uniform())


def root_raised_cosine(t):
    b = model.ROLLOFF
    if t == 0.0:
        return 1.0 - b + 4.0 * b / math.pi
    if 1.0 - 1e-12 < (4.0 * b * t) ** 2 < 1.0 + 1e-12:
        return b / math.sqrt(2.0) * ((1.0 + 2.0 / math.pi) * math.sin(math.pi / (4.0 * b))
                                     + (1.0 - 2.0 / math.pi) * math.cos(math.pi / (4.0 * b)))
    return ((math.sin(math.pi * t * (1.0 - b)) + 4.0 * b * t * math.cos(math.pi * t * (1.0 + b)))
            / (math.pi * t * (1.0 - (4.0 * b * t) ** 2)))


def render(burst, symbols):
    """Samples of one burst segment as the testbench renders them with the carrier ahead of the
    receive filter, in the same order of operations, so the quantized samples agree"""
    lead, guard, amplitude = burst["lead"], burst["guard"], burst["amplitude"]
    total = 4 * (lead + len(symbols) + guard)
    length = total + 2 * SPAN
    offset = (burst["timing"] + 0.5) / 1024.0
    t0 = 4.0 * lead + offset
    frequency = burst["freq"] * 1e-6
    phase = 2.0 * math.pi * burst["phase"] / 360000.0
    sigma = amplitude / math.sqrt(10.0 ** (ESN0_QDB / 4.0 / 10.0))

    # Filters, indexed by sample distance plus the span
    receive = [root_raised_cosine((m - SPAN) / 4.0) for m in range(2 * SPAN + 1)]
    scale = 0.0
    for tap in receive:
        scale += tap ** 2
    scale = math.sqrt(scale)
    receive = np.array([tap / scale for tap in receive])
    pulse_i = np.array([root_raised_cosine((m - SPAN - offset) / 4.0) / scale for m in range(2 * SPAN + 1)])
    pulse_q = np.array([root_raised_cosine((m - SPAN - offset - 2.0) / 4.0) / scale for m in range(2 * SPAN + 1)])

    # Pulses, the UW and everything after it turned by quarter turns
    sent_i = np.zeros(length)
    sent_q = np.zeros(length)
    for k, (bit_i, bit_q) in enumerate(symbols):
        part_i = (-1.0 if bit_i else 1.0) * pulse_i
        part_q = (-1.0 if bit_q else 1.0) * pulse_q
        if k >= model.PREAMBLE_SYMBOLS:
            for _ in range(burst["rotation"]):
                part_i, part_q = -part_q, part_i
        j = 4 * lead + 4 * k
        sent_i[j:j + 2 * SPAN + 1] += part_i
        sent_q[j:j + 2 * SPAN + 1] += part_q

    # Carrier and white noise
    generator = Generator(burst["seed"])
    for n in range(length):
        theta = 2.0 * math.pi * frequency * ((n - SPAN) - t0) / 4.0 + phase
        cosine, sine = math.cos(theta), math.sin(theta)
        value_i = amplitude * (sent_i[n] * cosine - sent_q[n] * sine)
        value_q = amplitude * (sent_i[n] * sine + sent_q[n] * cosine)
        sent_i[n] = value_i + sigma * generator.gaussian()
        sent_q[n] = value_q + sigma * generator.gaussian()

    # Receive filter
    rail_i = np.zeros(total)
    rail_q = np.zeros(total)
    for m, tap in enumerate(receive):
        rail_i = rail_i + tap * sent_i[m:m + total]
        rail_q = rail_q + tap * sent_q[m:m + total]
    rail_i = np.clip(np.floor(rail_i + 0.5), -2048, 2047)
    rail_q = np.clip(np.floor(rail_q + 0.5), -2048, 2047)
    return rail_i + 1j * rail_q


class OldBlocks(receiver.DataBlocks):
    """The early UW miss of revision 25baa44: its second case ends the search on any two blocks in
    a row that are not data once two data blocks were seen, and nothing restarts the count"""

    def add(self, values, k, amplitude):
        soft = [receiver.search_soft(values[1].real, amplitude), receiver.search_soft(values[3].imag, amplitude)]
        self.sums = [total + value for total, value in zip(self.sums, soft)]
        self.magnitude += abs(soft[0]) + abs(soft[1])
        if k % receiver.SEARCH_BLOCK_SYMBOLS != receiver.SEARCH_BLOCK_SYMBOLS - 1:
            return False
        spread = abs(self.sums[0]) + abs(self.sums[1])
        data = 2 * spread < self.magnitude
        carrier = 4 * spread >= 3 * self.magnitude and self.magnitude > 0
        self.blocks.append((self.sums[0], self.sums[1], self.magnitude, data))
        self.sums = [0, 0]
        self.magnitude = 0
        if carrier:
            self.last_carrier = k
        if data:
            self.run += 1
            self.seen = min(self.seen + 1, receiver.DATA_BLOCKS_SEEN)
            self.quiet = 0
            return self.run == receiver.DATA_BLOCKS_TO_MISS
        if carrier:
            self.run = 0
        self.quiet += 1
        return self.seen == receiver.DATA_BLOCKS_SEEN and self.quiet == 2

    def restart(self):
        pass


def decode(samples, burst, blocks):
    """Reports and UW misses of the receiver with the given early-miss rule"""
    current = receiver.DataBlocks
    receiver.DataBlocks = blocks
    misses = []
    try:
        reports = receiver.receive_all(samples, burst["threshold"], 16, UW_SELECT,
                                       window=(burst["open"], burst["open"] + 4 * WINDOW_SYMBOLS), misses=misses)
    finally:
        receiver.DataBlocks = current
    return reports, misses


def threshold(amplitude):
    """CH_THRESHOLD midway between the noise and the preamble, as the testbench sets it"""
    sigma = amplitude / math.sqrt(10.0 ** (ESN0_QDB / 4.0 / 10.0))
    noise = 2.0 * sigma ** 2
    preamble = 2.0 * amplitude ** 2 + 2.0 * sigma ** 2
    return math.floor((noise + preamble) / 2.0 + 0.5)


def draw(rng):
    """A burst placed so that its first UW chip is taken on the tracked symbol drawn"""
    amplitude = int(rng.integers(160, 957))
    burst = dict(rate=int(rng.integers(0, 5)), rs=int(rng.integers(0, 2)), spare=int(rng.integers(0, 1 << 17)),
                 data=int(rng.integers(0, 256)), amplitude=amplitude, rotation=int(rng.integers(0, 4)),
                 freq=int(rng.choice([-1, 1]) * rng.integers(50000, 80001)), phase=int(rng.integers(0, 360000)),
                 lead=int(rng.integers(16, 65)), guard=int(rng.integers(8, 33)), timing=int(rng.integers(0, 4096)),
                 seed=int(rng.integers(0, 1 << 32)), start=int(rng.choice(UW_STARTS)))
    burst["threshold"] = threshold(amplitude)
    t0 = 4.0 * burst["lead"] + (burst["timing"] + 0.5) / 1024.0
    burst["open"] = 4 * int(round((t0 + 4 * model.PREAMBLE_SYMBOLS - TRACK_OFFSET - 4 * burst["start"]) / 4.0))
    return burst


def placed_start(burst):
    instant = 4.0 * burst["lead"] + (burst["timing"] + 0.5) / 1024.0 + 4 * model.PREAMBLE_SYMBOLS
    return math.floor((instant - burst["open"] - TRACK_OFFSET) / 4.0 + 0.5)


def burst_symbols(burst):
    t = 8 if burst["rs"] else 16
    word = model.header_word(burst["rate"], burst["rs"], 1, 1, burst["spare"])
    return model.burst_symbols(word, model.crc8(word), UW_SELECT, [model.rs_encode([burst["data"]], t)],
                               burst["rate"])


def examine(burst):
    """The symbol on which the old rule ends the search early inside the UW, or None, and whether
    the current receiver decodes the burst with no UW miss"""
    samples = render(burst, burst_symbols(burst))
    burst["sum"] = int(np.abs(samples.real).sum() + np.abs(samples.imag).sum())
    old_reports, old_misses = decode(samples, burst, OldBlocks)
    ended = None
    if old_misses and old_misses[0][2] and old_misses[0][1] >= burst["start"]:
        if not any(r["status"] == "ok" and r["bytes"] == [burst["data"]] for r in old_reports):
            ended = old_misses[0][1]
    if ended is None:
        return None, False
    reports, misses = decode(samples, burst, receiver.DataBlocks)
    decoded = (not misses and len(reports) == 1 and reports[0]["status"] == "ok"
               and reports[0]["bytes"] == [burst["data"]])
    return ended, decoded


def search(job):
    seed, index, draws = job
    rng = np.random.default_rng([seed, index])
    found = []
    for _ in range(draws):
        burst = draw(rng)
        if placed_start(burst) != burst["start"]:
            continue
        ended, decoded = examine(burst)
        if ended is not None:
            found.append((burst, ended, decoded))
    return found


def line(index, burst, ended):
    return (f"{index} {burst['threshold']} {burst['open']} {burst['lead']} {burst['guard']} {burst['timing']} "
            f"{burst['amplitude']} {burst['freq']} {burst['phase']} {burst['rotation']} {burst['rate']} "
            f"{burst['rs']} {burst['spare']} {burst['data']:02x} {burst['seed']} {burst['sum']} "
            f"{burst['start']} {ended}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", type=int, default=32)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--draws", type=int, default=50, help="draws per search job")
    parser.add_argument("--jobs-max", type=int, default=1000, help="search jobs before giving up")
    parser.add_argument("--keep", help="the cases to write, as their numbers in order of finding, comma-separated")
    parser.add_argument("--out", default="../tests/cases/uw_block_late.txt")
    args = parser.parse_args()
    cases = []
    tried = 0
    with Pool(args.jobs) as pool:
        for found in pool.imap(search, [(args.seed, index, args.draws) for index in range(args.jobs_max)]):
            tried += args.draws
            for burst, ended, decoded in found:
                print(f"draw {tried}: ends on tracked symbol {ended}, UW from {burst['start']}, "
                      f"{'decoded' if decoded else 'NOT decoded'} by the current rule", flush=True)
                if decoded:
                    cases.append((burst, ended))
            if len(cases) >= args.cases:
                pool.terminate()
                break
    if len(cases) < args.cases:
        raise SystemExit(f"only {len(cases)} cases in {tried} draws")
    cases = cases[:args.cases]
    command = f"--cases {args.cases} --seed {args.seed} --draws {args.draws}"
    if args.keep:
        cases = [cases[int(number)] for number in args.keep.split(",")]
        command += f" --keep {args.keep}"
    lines = [f"# Written by dv/model/uw_block_late.py {command}",
             "# case, CH_THRESHOLD, open_at, lead, guard, timing, amplitude, offset, phase, rotation, rate,"
             " RS code, spare, data byte, noise seed, sum of |I| + |Q| over the segment,"
             " tracked symbol of the first UW chip,"
             f" symbol on which revision 25baa44's rule ends the search (UW {UW_SELECT}, 10 dB, k' = 1, I = 1)"]
    lines += [line(index, burst, ended) for index, (burst, ended) in enumerate(cases)]
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
