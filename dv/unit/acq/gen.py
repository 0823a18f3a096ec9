#!/usr/bin/env python3
"""Write FFT and peak-search vectors for the acquisition unit testbench."""
import argparse
import os

import numpy as np

POINTS = 128
SUM_MAX = 8191
SUM_MIN = -8192
COMPONENT_SHIFT = 6
FREQ_PER_BIN = 1 << 17
PEAK_TEST = 8
BIN_TOLERANCE = 32


def clip_sums(values):
    return np.clip(np.round(values), SUM_MIN, SUM_MAX).astype(int)


def tone(rng, amplitude, bin_position, noise=0.0):
    n = np.arange(POINTS)
    phase = rng.uniform(0, 2 * np.pi)
    x = amplitude * np.exp(1j * (2 * np.pi * bin_position * n / POINTS + phase))
    x = x + noise * (rng.standard_normal(POINTS) + 1j * rng.standard_normal(POINTS))
    return clip_sums(x.real), clip_sums(x.imag)


def expected(i, q, acq_range):
    spectrum = np.fft.fft(i + 1j * q)
    # The design squares components scaled to 16 bits.
    power = np.abs(spectrum / (1 << COMPONENT_SHIFT)) ** 2
    signed_bins = np.arange(-acq_range, acq_range + 1)
    candidates = power[signed_bins % POINTS]
    order = np.argsort(-candidates, kind="stable")
    peak = int(signed_bins[order[0]])
    runner_up = candidates[order[1]] if len(order) > 1 else 0.0
    # Silence ties every bin, and the design then keeps the lowest signed bin like the sort.
    check_peak = candidates[order[0]] > 1.01 * runner_up or not candidates.any()

    total = power.sum()
    p0 = power[peak % POINTS]
    low = power[(peak - 1) % POINTS]
    high = power[(peak + 1) % POINTS]
    # A frame with no power fails
    passed = total > 0 and PEAK_TEST * p0 >= total
    check_pass = total == 0 or abs(PEAK_TEST * p0 / total - 1.0) > 0.01

    numerator = high - low
    curvature = 2 * p0 - low - high
    if curvature <= 0 or abs(numerator) > curvature:
        delta = 0.0 if numerator == 0 else 0.5 * np.sign(numerator)
    else:
        delta = numerator / (2 * curvature)
    freq = int(round((peak + delta) * FREQ_PER_BIN))
    # Rounding the components to 16 bits moves the ratio by about one part in the peak amplitude.
    amplitude = np.sqrt(p0)
    tolerance = int(FREQ_PER_BIN * (0.01 + 2.0 / max(amplitude, 1.0)))
    return spectrum, peak, passed, check_peak, check_pass, freq, tolerance


def make_cases(rng):
    cases = []
    # Clean tones across the range, centred and between bins
    for position in [0.0, 0.25, 0.5, -3.4, 7.75, -16.0, 16.45, 31.9, -31.6, 12.1]:
        cases.append((tone(rng, rng.uniform(500, 8000), position), 32))
    # Tones in noise
    for _ in range(12):
        acq_range = int(rng.integers(1, 33))
        position = rng.uniform(-acq_range, acq_range)
        cases.append((tone(rng, rng.uniform(300, 3000), position, rng.uniform(50, 600)), acq_range))
    # Noise alone, which should mostly fail the peak test
    for _ in range(6):
        cases.append((tone(rng, 0.0, 0.0, rng.uniform(100, 2000)), int(rng.integers(1, 33))))
    # Peak outside a narrow range, so the edge bin is taken and the estimate clamps towards it
    cases.append((tone(rng, 4000, 9.3), 8))
    cases.append((tone(rng, 4000, -12.3), 10))
    cases.append((tone(rng, 4000, 3.5), 3))
    # Two tones
    i1, q1 = tone(rng, 3000, 5.2)
    i2, q2 = tone(rng, 1500, -20.7)
    cases.append(((clip_sums(i1 + i2), clip_sums(q1 + q2)), 32))
    # Full scale at DC and at the band edge, and silence
    cases.append(((np.full(POINTS, SUM_MAX), np.full(POINTS, SUM_MAX)), 32))
    alternate = np.where(np.arange(POINTS) % 2 == 0, SUM_MIN, SUM_MAX)
    cases.append(((alternate, clip_sums(-alternate)), 32))
    cases.append(((np.zeros(POINTS, dtype=int), np.zeros(POINTS, dtype=int)), 1))
    return cases



# Channel scenarios for the whole unit, with a sample-exact model of the detector, the windows and
# the decimation.
SAMPLES_PER_SYMBOL = 4
SKIP = 32
ACQUIRE = 544
LONG_FRAC = 6
STREAM = 6000
NOISE = 30.0
UPDATE_ACK, UPDATE_ACQUIRE, UPDATE_SEARCH, UPDATE_TRACK, UPDATE_IDLE, UPDATE_FLUSH = range(6)
EVENT_PEAK_FAIL, EVENT_DISCARD, EVENT_DETECT = 1, 3, 4
# Special actions of the testbench. DROP overflows the ring at the step for sample a, so samples
# a to b - 1 are lost. RETURN sends the channel back to search at sample a after its first track,
# as after a burst of unknown length. CANCEL writes CANCEL just before the step for sample a.
(SPECIAL_NONE, SPECIAL_DISABLE, SPECIAL_OVERFLOW, SPECIAL_REPLACE, SPECIAL_DROP, SPECIAL_RETURN,
 SPECIAL_CANCEL) = range(7)
# Hold-off on entry: none, or up to a known sample (any value from 0 on)
REARM_NONE = -1
# ARM with CANCEL lands just before the step for this sample
REPLACE_SAMPLE = 300


class Window:
    def __init__(self, free_run, open_at, close_at):
        self.free_run = free_run
        self.open_at = open_at
        self.close_at = close_at

    def holds(self, n):
        return self.free_run or self.open_at <= n < self.close_at


def model_channel(i, q, threshold, acq_range, windows, rearm, special=SPECIAL_NONE, a=0, b=0):
    """rearm is REARM_NONE or the sample at which a known hold-off ends."""
    updates = [(UPDATE_ACK, 0, 0, 0)]
    events = []
    pops = []
    windows = list(windows)
    active = windows.pop(0) if windows else None
    seen = False
    position = 0
    held = rearm >= 0
    pending = False
    chained = False
    group_sum = 0
    long_average = 0
    mode = "search"
    detect = offset = 0
    returned = False
    sums_i = np.zeros(POINTS, dtype=int)
    sums_q = np.zeros(POINTS, dtype=int)

    def upkeep(n):
        nonlocal active, seen
        if active is None:
            return []
        seen_now = seen or active.free_run or n < active.close_at
        if not active.free_run and active.close_at <= n + 1:
            pops.append(int(not seen_now))
            active = windows.pop(0) if windows else None
            seen = False
            return [EVENT_DISCARD] if not seen_now else []
        seen = seen_now
        return []

    n = 0
    while n < len(i):
        if special == SPECIAL_REPLACE and n == REPLACE_SAMPLE:
            active = windows.pop(0) if windows else None
            seen = False
            chained = False
        if special == SPECIAL_CANCEL and n == a:
            active = None
            windows = []
            chained = False
        # Dropped samples restart the groups at the next sample and keep the rest, except that a
        # drop in acquire abandons the detection and its hold on the window
        if special == SPECIAL_DROP and n == a:
            assert mode == "search" or offset < ACQUIRE
            updates.append((UPDATE_FLUSH, 0, 0, 0))
            if mode == "acquire":
                chained = False
            mode = "search"
            position = group_sum = 0
            n = b
            continue
        # A hold-off to a known sample restarts the detector at that sample or the first one after
        if mode == "search" and held and n >= rearm:
            held = pending = False
            position = group_sum = long_average = 0
        power = int(i[n]) ** 2 + int(q[n]) ** 2
        in_window = active is not None and active.holds(n)
        check = pending and mode == "search" and (in_window or chained)
        group_sum += power
        pending = False
        if position == 3:
            long_next = long_average + ((16 * group_sum - long_average) >> 4)
            pending = not held and long_next >= threshold << LONG_FRAC
            long_average = long_next
            group_sum = 0
        position = (position + 1) % 4

        if mode == "search":
            discards = upkeep(n)
            chained = check
            if check:
                events.append(EVENT_DETECT)
                updates.append((UPDATE_ACQUIRE, n, 0, 0))
                mode = "acquire"
                detect = n
                offset = 1
                sums_i[:] = 0
                sums_q[:] = 0
            events.extend(discards)
            n += 1
            continue

        if offset >= SKIP:
            sums_i[(offset - SKIP) // 4] += int(i[n])
            sums_q[(offset - SKIP) // 4] += int(q[n])
        offset += 1
        n += 1
        if offset == ACQUIRE:
            _, _, passed, _, check_pass, freq, tolerance = expected(sums_i, sums_q, acq_range)
            assert check_pass
            if passed:
                updates.append((UPDATE_TRACK, detect, freq, tolerance))
                if special != SPECIAL_RETURN or returned:
                    return updates, events, pops
                # Back from a burst of unknown length with the detector as the FFT window left it
                updates.append((UPDATE_ACK, 0, 0, 0))
                returned = True
                mode = "search"
                n = a
                continue
            events.append(EVENT_PEAK_FAIL)
            updates.append((UPDATE_SEARCH, detect + ACQUIRE, 0, 0))
            mode = "search"
            events.extend(upkeep(detect + ACQUIRE - 1))
    return updates, events, pops


def stream(rng, parts, noise=NOISE):
    """Noise with tone or noise bursts given as (start, length, amplitude, cycles per symbol)."""
    n = np.arange(STREAM)
    x = noise * (rng.standard_normal(STREAM) + 1j * rng.standard_normal(STREAM))
    for start, length, amplitude, freq in parts:
        span = slice(start, start + length)
        if freq is None:
            x[span] += amplitude * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
        else:
            phase = 2 * np.pi * freq * n[span] / SAMPLES_PER_SYMBOL + rng.uniform(0, 2 * np.pi)
            x[span] += amplitude * np.exp(1j * phase)
    limit = (1 << 11) - 1
    return (np.clip(np.round(x.real), -limit, limit).astype(int),
            np.clip(np.round(x.imag), -limit, limit).astype(int))


def make_scenario(rng):
    free = Window(True, 0, 0)
    threshold = 20000
    level = 400
    tail = int(level / np.sqrt(2))
    midway = int(2 * NOISE ** 2 + level ** 2 / 2)
    plain = (SPECIAL_NONE, 0, 0)
    channels = []
    # Search entered inside a burst with detection held off to its last sample. The burst's tail
    # carries half its power and the next burst follows at the minimum guard of 32 samples.
    channels.append((stream(rng, [(0, 700, level, 0.051), (700, 800, tail, 0.051),
                                  (1532, 1400, level, -0.03)]), midway, 32, [free], 1500, plain))
    # Scheduled window around the burst start, offset near the range edge, and a hold-off to a
    # known sample that has already passed
    channels.append((stream(rng, [(1500, 1400, 500, -0.118)]), threshold, 16,
                     [Window(False, 1000, 2400)], 0, plain))
    # First window closes before the burst, the queued one catches it
    channels.append((stream(rng, [(2000, 1400, 700, 0.02)]), threshold, 8,
                     [Window(False, 100, 1800), Window(False, 2300, 4000)], REARM_NONE, plain))
    # Empty window discarded at once, then free run. ARM with CANCEL then replaces the free run,
    # which has been open, with a window that closed long ago, and a free run is queued behind it
    channels.append((stream(rng, [(900, 1400, 400, -0.07)]), threshold, 32,
                     [Window(False, 0, 0), free, Window(False, 100, 200), free], REARM_NONE,
                     (SPECIAL_REPLACE, 0, 0)))
    # Noise burst fails the peak test until it ends, then a tone burst
    channels.append((stream(rng, [(300, 1500, 400, None), (3200, 1400, 500, 0.09)]), threshold, 32,
                     [free], REARM_NONE, plain))
    # Back to search in the silence after a burst of unknown length. The pending detection of
    # the FFT window's last group is taken at the first sample, the link fails on the noise, and
    # the next burst is detected as usual.
    channels.append((stream(rng, [(300, 700, level, 0.03), (2500, 1400, level, -0.03)]), threshold,
                     32, [free], REARM_NONE, (SPECIAL_RETURN, 1400, 0)))
    # Disabled while acquiring
    channels.append((stream(rng, [(800, 1400, 600, 0.01)]), threshold, 32, [free], REARM_NONE,
                     (SPECIAL_DISABLE, 0, 0)))
    # Ring overflow while searching noise
    channels.append((stream(rng, []), threshold, 32, [free], REARM_NONE,
                     (SPECIAL_OVERFLOW, 0, 0)))
    # A slot window closes while its link fails on a strong noise burst. The chain goes on past
    # the close and past a queued window that is discarded, and tracks the tone burst after it.
    slots = [Window(False, 300, 400), Window(False, 500, 600)]
    channels.append((stream(rng, [(200, 1300, 400, None), (1500, 1400, 500, 0.05)]), threshold,
                     32, slots, REARM_NONE, plain))
    # The same with CANCEL while the first link acquires, so the chain stops at the close
    channels.append((stream(rng, [(200, 1300, 400, None), (1500, 1400, 500, 0.05)]), threshold,
                     32, slots, REARM_NONE, (SPECIAL_CANCEL, 600, 0)))
    # Back to search inside the noise of a failed burst after its slot has closed. The links go
    # on outside the window until one passes on the next burst.
    channels.append((stream(rng, [(300, 600, level, 0.03), (900, 800, level, None),
                                  (2000, 1400, level, -0.05)]), threshold, 32,
                     [Window(False, 300, 400)], REARM_NONE, (SPECIAL_RETURN, 1200, 0)))
    # Drop in search just after a group that left a pending detection. The window opens at the
    # first sample after the drop, which takes the detection.
    channels.append((stream(rng, [(200, 1600, level, 0.02)]), threshold, 32,
                     [Window(False, 1000, 3000)], REARM_NONE, (SPECIAL_DROP, 804, 1000)))
    # Drop in acquire halfway through a group. The groups restart at the next sample with the long
    # average kept, so the next detection follows one group later.
    channels.append((stream(rng, [(200, 1600, level, -0.02)]), threshold, 32,
                     [Window(False, 400, 3000)], REARM_NONE, (SPECIAL_DROP, 602, 1001)))
    # Drop during a hold-off to a known sample, which still ends at that sample
    channels.append((stream(rng, [(0, 1900, level, 0.04), (2032, 1400, 500, -0.03)]), threshold,
                     32, [free], 2000, (SPECIAL_DROP, 700, 1100)))
    # Noise-free channel at the lowest threshold. The long average of a short carrier stays above
    # it well into the silence, and the links that land there see frames with no power and fail.
    channels.append((stream(rng, [(0, 400, level, 0.02), (2000, 1400, level, 0.06)], noise=0.0),
                     2, 32, [Window(False, 420, 6000)], REARM_NONE, plain))
    return channels


def write_scenario(path, rng):
    lines = []
    channels = make_scenario(rng)
    lines.append(f"{len(channels)} {STREAM}")
    for (i, q), threshold, acq_range, windows, rearm, (special, a, b) in channels:
        updates, events, pops = model_channel(i, q, threshold, acq_range, windows, rearm, special,
                                              a, b)
        if special == SPECIAL_DISABLE:
            cut = [k for k, u in enumerate(updates) if u[0] == UPDATE_ACQUIRE][0]
            updates = updates[:cut + 1] + [(UPDATE_IDLE, 0, 0, 0)]
            events = [EVENT_DETECT]
            assert not pops
        elif special == SPECIAL_OVERFLOW:
            assert len(updates) == 1 and not events and not pops
            updates = updates + [(UPDATE_FLUSH, 0, 0, 0)]
        lines.append(f"{threshold} {acq_range} {rearm} {special} {a} {b} {len(windows)}")
        lines.extend(f"{int(w.free_run)} {w.open_at} {w.close_at}" for w in windows)
        lines.extend(f"{x} {y}" for x, y in zip(i, q))
        lines.append(str(len(updates)))
        lines.extend(" ".join(str(v) for v in u) for u in updates)
        lines.append(" ".join(str(v) for v in [len(events)] + events))
        lines.append(" ".join(str(v) for v in [len(pops)] + pops))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channels", type=int, default=32)
    parser.add_argument("--depth", type=int, default=8)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    cases = make_cases(rng)
    lines = [str(len(cases))]
    for (i, q), acq_range in cases:
        spectrum, peak, passed, check_peak, check_pass, freq, tolerance = expected(i, q, acq_range)
        lines.append(" ".join(str(v) for v in [
            acq_range, int(check_peak), peak, int(check_pass), int(passed), int(check_peak), freq,
            tolerance, BIN_TOLERANCE]))
        lines.extend(f"{a} {b}" for a, b in zip(i, q))
        lines.extend(f"{int(round(v.real))} {int(round(v.imag))}" for v in spectrum)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "vectors.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    write_scenario(os.path.join(args.out, "scenario.txt"), rng)


if __name__ == "__main__":
    main()
