#!/usr/bin/env python3
"""Cases of coarse_window: a scheduled window opens on the payload of an undetected burst A, and
its first detection takes a coarse frequency 2.5 to 7 bins away from the next burst B."""
import argparse
import math
from multiprocessing import Pool

import numpy as np

import bdm_model as model
import bdm_receiver as receiver

ACQ_BINS = 16
GUARD = 8
FIRST_X = 8.0
LAST_X = 20.0
LOWEST_ERROR = 2.5
HIGHEST_ERROR = 7.0
OFFSET_LIMIT = 40000
NOISY_QDB = 24
NOISY_DRAWS = 16
NOISY_SHARE = 0.75
PASS_MARGIN = 1.02
PHASES = 64
PAYLOAD_GAP = 16

# The window lands on the first case at sample 3080. Only A's data, spare bits and CRC bit and the
# two phases are left to draw, because the numbers below fix everything else.
EXAMPLE = dict(
    a=dict(lead=100, timing=1003, amplitude=179, freq=15000, rate=1, rs=0, kprime=37, depth=1),
    b=dict(timing=3583, amplitude=358, freq=-22500, rate=3, rs=1, kprime=5, depth=2),
    open_at=3080, error=3.91)


def symbols_of(burst, uw):
    t = 16 if burst["rs"] == 0 else 8
    codewords = [model.rs_encode(block, t) for block in burst["data"]]
    word = model.header_word(burst["rate"], burst["rs"], burst["kprime"], burst["depth"], burst["spare"])
    crc = model.crc8(word)
    if burst["crc_bit"] >= 0:
        crc ^= 1 << burst["crc_bit"]
    return model.burst_symbols(word, crc, uw, codewords, burst["rate"])


def payload_symbols(burst):
    bits = 8 * burst["depth"] * (burst["kprime"] + (32 if burst["rs"] == 0 else 16)) + 6
    return (len(model.conv_encode([0] * bits, burst["rate"])) + 1) // 2


def render(burst, symbols, lead, guard, sigma=0.0, rng=None, phase_mdeg=None):
    phase = burst["phase"] if phase_mdeg is None else phase_mdeg
    signal, t0 = model.render(symbols, lead, guard, burst["freq"] * 1e-6, 2.0 * math.pi * phase / 360000.0,
                              (burst["timing"] + 0.5) / 1024.0, burst["amplitude"], sigma, rng)
    return signal, t0


def quantized(signal):
    rail_i, rail_q = model.quantize(signal)
    return rail_i + 1j * rail_q


def acquisition(sums):
    """Coarse frequency in bins and 8 P0 over the total, by the rule of receiver.acquire"""
    power = np.abs(np.fft.fft(sums)) ** 2
    bins = np.arange(-ACQ_BINS, ACQ_BINS + 1)
    peak = int(bins[int(np.argmax(power[bins % receiver.FFT_POINTS]))])
    centre = power[peak % receiver.FFT_POINTS]
    delta = receiver.parabola(power[(peak - 1) % receiver.FFT_POINTS], centre, power[(peak + 1) % receiver.FFT_POINTS])
    return peak + delta, 8.0 * centre / power.sum()


def window_sums(samples, detection):
    start = detection + receiver.FFT_START
    return samples[start:start + 4 * receiver.FFT_POINTS].reshape(receiver.FFT_POINTS, 4).sum(axis=1)


class Case:

    def __init__(self, a, b, uw, noisy):
        self.a, self.b, self.uw, self.noisy = a, b, uw, noisy
        self.a_symbols = symbols_of(a, uw)
        self.b_symbols = [(0, 0)] * model.PREAMBLE_SYMBOLS
        self.b_first = 4 * (a["lead"] + len(self.a_symbols) + GUARD)
        self.preamble = self.b_first + (b["timing"] + 0.5) / 1024.0
        weaker = min(a["amplitude"], b["amplitude"])
        self.sigma = model.noise_sigma(b["amplitude"], NOISY_QDB / 4.0) if noisy else 0.0
        self.threshold = int(2.0 * self.sigma ** 2 + weaker ** 2) if noisy else int(0.6 * 2.0 * weaker ** 2)

    def x(self, detection):
        return (detection + receiver.TRACK_START - 1 - self.preamble) / 4.0

    def samples(self, rng=None):
        sigma = self.sigma if rng else 0.0
        a, _ = render(self.a, self.a_symbols, self.a["lead"], GUARD, sigma, rng)
        b, _ = render(self.b, self.b_symbols, 0, 32, sigma, rng)
        return np.concatenate([quantized(a), quantized(b)])

    def error(self, coarse):
        return coarse - self.b["freq"] * 1e-6 * receiver.FFT_POINTS

    def detection(self, samples, open_at):
        return receiver.EnergyDetector(np.abs(samples) ** 2, self.threshold, 0).next_detection(open_at)

    def choose_phases(self, rng, open_at, wanted=None):
        """Phases of A and B, A's relative to B's stepped from a random start, for which the
        window at open_at passes with the coarse error wanted (or any in range), else None"""
        a_part, _ = render(self.a, self.a_symbols, self.a["lead"], GUARD, phase_mdeg=0)
        b_part, _ = render(self.b, self.b_symbols, 0, 32, phase_mdeg=0)
        a_sums = window_sums(np.concatenate([a_part, np.zeros(len(b_part))]), open_at)
        b_sums = window_sums(np.concatenate([np.zeros(len(a_part)), b_part]), open_at)
        start = int(rng.integers(0, 360000))
        for step in rng.permutation(PHASES):
            turn = (start + step * 360000 // PHASES) % 360000
            coarse, ratio = acquisition(a_sums * np.exp(2j * math.pi * turn / 360000.0) + b_sums)
            error = abs(self.error(coarse))
            if ratio < PASS_MARGIN or not LOWEST_ERROR <= error <= HIGHEST_ERROR:
                continue
            if wanted is not None and abs(error - wanted) > 0.05:
                continue
            b_phase = int(rng.integers(0, 360000))
            return (b_phase + turn) % 360000, b_phase
        return None

    def check(self, open_at, rng, wanted=None):
        """Coarse error of the quantized samples noise-free, and the share of noisy draws that
        pass with an error in range, or None when the placement does not hold"""
        samples = self.samples()
        if self.detection(samples, open_at) != open_at:
            return None
        coarse, passed = receiver.acquire(samples, open_at, ACQ_BINS)
        coarse *= receiver.FFT_POINTS
        error = self.error(coarse)
        if not passed or acquisition(window_sums(samples, open_at))[1] < PASS_MARGIN:
            return None
        if not LOWEST_ERROR <= abs(error) <= HIGHEST_ERROR:
            return None
        if wanted is not None and round(abs(error), 2) != wanted:
            return None
        share = 1.0
        if self.noisy:
            hits = 0
            for _ in range(NOISY_DRAWS):
                noisy = self.samples(rng)
                detection = self.detection(noisy, open_at)
                if detection is None:
                    continue
                coarse, passed = receiver.acquire(noisy, detection, ACQ_BINS)
                hits += passed and LOWEST_ERROR <= abs(self.error(coarse * receiver.FFT_POINTS)) <= HIGHEST_ERROR
            share = hits / NOISY_DRAWS
            if share < NOISY_SHARE:
                return None
        return error, share


def draw_a(rng, amplitude, fixed=None):
    a = dict(fixed) if fixed else dict(lead=int(rng.integers(16, 101)), timing=int(rng.integers(0, 4096)),
                                       amplitude=amplitude, depth=1,
                                       freq=int(rng.integers(-OFFSET_LIMIT, OFFSET_LIMIT + 1)))
    while not fixed:
        a.update(rate=int(rng.integers(0, 5)), rs=int(rng.integers(0, 2)), kprime=int(rng.integers(1, 61)))
        if payload_symbols(a) >= 140:
            break
    a.update(spare=int(rng.integers(0, 1 << 17)), crc_bit=int(rng.integers(0, 8)),
             data=[[int(v) for v in rng.integers(0, 256, a["kprime"])] for _ in range(a["depth"])])
    return a


def draw_b(rng, noisy):
    return dict(timing=int(rng.integers(0, 4096)), amplitude=int(rng.integers(160, 501)),
                freq=int(rng.integers(-OFFSET_LIMIT, OFFSET_LIMIT + 1)),
                rate=int(rng.integers(0, 3 if noisy else 5)), rs=int(rng.integers(0, 2)),
                kprime=int(rng.integers(4, 25)), depth=int(rng.integers(1, 3)))


def example(rng):
    tries = 0
    while True:
        tries += 1
        case = Case(draw_a(rng, 0, EXAMPLE["a"]), dict(EXAMPLE["b"]), int(rng.integers(0, 4)), False)
        phases = case.choose_phases(rng, EXAMPLE["open_at"], EXAMPLE["error"])
        if phases is None:
            continue
        case.a["phase"], case.b["phase"] = phases
        result = case.check(EXAMPLE["open_at"], rng, EXAMPLE["error"])
        if result is not None:
            return case, EXAMPLE["open_at"], result, tries


def drawn(rng, noisy):
    tries = 0
    while True:
        tries += 1
        b = draw_b(rng, noisy)
        a = draw_a(rng, int(round(b["amplitude"] * rng.uniform(0.5, 2.0))))
        case = Case(a, b, int(rng.integers(0, 4)), noisy)
        x = rng.uniform(FIRST_X, LAST_X)
        open_at = 4 * int(round((case.preamble + 4.0 * x - receiver.TRACK_START + 1) / 4.0))
        if not FIRST_X <= case.x(open_at) <= LAST_X:
            continue
        if open_at < 4 * (a["lead"] + model.HEADER_SYMBOLS + model.UW_LAST_SYMBOL + 1 + PAYLOAD_GAP):
            continue
        phases = case.choose_phases(rng, open_at)
        if phases is None:
            continue
        a["phase"], b["phase"] = phases
        result = case.check(open_at, rng)
        if result is not None:
            return case, open_at, result, tries


def make_case(job):
    """One case from its own generator, so that the cases can be drawn in parallel"""
    seed, index = job
    rng = np.random.default_rng([seed, index])
    case, open_at, result, tries = example(rng) if index == 0 else drawn(rng, index % 2 == 1)
    return line(index, case, open_at, result), (f"case {index}: x {case.x(open_at):.2f}, error {result[0]:+.2f} bins, "
                                                f"noisy share {result[1]:.2f}, {tries} draws")


def line(index, case, open_at, result):
    a, b = case.a, case.b
    data = "".join(f"{value:02x}" for block in a["data"] for value in block)
    return (f"{index} {NOISY_QDB if case.noisy else -1} {case.threshold} {case.uw} {open_at} "
            f"{a['lead']} {a['timing']} {a['amplitude']} {a['freq']} {a['phase']} {a['rate']} {a['rs']} "
            f"{a['kprime']} {a['depth']} {a['spare']} {a['crc_bit']} {data} "
            f"{b['timing']} {b['amplitude']} {b['freq']} {b['phase']} {b['rate']} {b['rs']} {b['kprime']} "
            f"{b['depth']} {case.x(open_at):.2f} {result[0]:.2f} {result[1]:.2f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", type=int, default=16)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--out", default="../tests/cases/coarse_window.txt")
    args = parser.parse_args()
    lines = [f"# dv/model/coarse_window.py --cases {args.cases} --seed {args.seed}",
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
