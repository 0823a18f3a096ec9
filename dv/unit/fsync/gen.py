#!/usr/bin/env python3
"""Stimulus and expected results for the frame sync unit test, from doc/burst_format.rst, with the
floating-point receiver's UW search as the reference for the bursts that carry no UW."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
import bdm_receiver  # noqa: E402

UW_PATTERNS = [0xab21157a2776f66a70887c31234cdbab, 0x464fde2cc82c35abc31fc5fc440d9f44,
               0x33e055da6898e5c16f2c92bbec598335, 0x586e4bfc8e815c31253e6a25e37d0ba6]
ROLL_OFF = 0.35
PREAMBLE = 256
UW_SYMBOLS = 64
HEADER_SYMBOLS = 46
TRACK_START = 544
SPAN = 12

# Outcomes the testbench expects
OK, HDR_FAIL, TRUNCATED, UW_MISS, QUIET = range(5)
# Bursts with their own checks: a noise-free timing sweep, a residual carrier angle at the UW, a
# carrier that drifts across the UW as after a late detection, and the search end rules (a carrier
# that turns into data, a carrier with one rail near zero, a UW after a run of data, data with a
# silent block after its fifth block, data blocks between carriers, a block that is neither
# between data blocks, a UW behind a carrier that runs past the last candidate, and a carrier up
# to symbol 330 followed by data or by data with every other block unbalanced), a UW behind a
# carrier whose phase jumps past the last candidate, which needs the preamble reference seeds,
# three blocks that are neither after data, and data before an early load of the carrier loop
(PLAIN, SWEEP, ANGLE, DRIFT, EARLY, ONE_RAIL, RUN, SILENT, RETURN, NEITHER, HOLD_UW, HOLD_DATA,
 HOLD_END, HOLD_SEED, THIRD, LOADED) = range(16)
SWEEP_STEPS = 64
ANGLE_DEGREES = (30.0, -30.0, 40.0, -40.0)
ANGLE_REPEATS = 4
ANGLE_ESN0 = 6.0
# Es/N0 (None without noise) and frequency error before the UW in cycles per symbol
DRIFT_CASES = [(None, 0.002), (None, -0.002), (None, 0.001), (None, -0.001),
               (10.0, 0.0023), (10.0, -0.0023), (10.0, 0.002), (10.0, -0.002),
               (10.0, 0.0015), (10.0, -0.0015), (10.0, 0.001), (10.0, -0.001),
               (6.0, 0.002), (6.0, -0.002), (6.0, 0.002), (6.0, -0.002)]
# Header code generators, octal
GEN_X = 0o171
GEN_Y = 0o133
# Events it injects, and where
NONE, LOCK, FLUSH = range(3)
AT_NONE, AT_PREAMBLE, AT_HEADER, AT_WAIT, AT_PAYLOAD, AT_WAIT_HELD = range(6)
# Search end rules
BLOCK_SYMBOLS = 16
DATA_BLOCKS = 6
SEEN_BLOCKS = 2
CARRIER_QUIET_BLOCKS = 2
QUIET_BLOCKS = 3
# Data whose rails change sign with this probability keeps its block sums small. The drawn data
# must pass the rule with this factor on the block magnitude, so that the soft values the bench
# drives, 3 or 4 where the drawn value is 1, still give a data block.
BUSY_FLIP = 0.7
DATA_MARGIN = 0.65
EARLY_CASES = [(0, None, 0.5), (37, None, None), (70, 6.0, None), (150, 2.0, None)]
# The one-rail carriers mostly read as carrier blocks, so their searches hold past the limit
ONE_RAIL_CASES = [(2.0, 45.0), (2.0, -45.0), (4.0, 45.0)]
# The run bursts start their data on tracked symbol 80, and their detection offset puts the UW
# confirmation 8 symbols into the sixth block or on its last symbol
RUN_DATA_START = 80
RUN_DETECT_OFFSETS = (17, 9)
RUN_UW = 2
# The silent burst is quiet from two symbols before block 7 to two after it, so that the block
# has no soft magnitude, with five data blocks before it and the sixth after it, which ends the
# search on symbol 143. The silence comes after the first 96 tracked symbols, because the UW
# window scales by the level that the unit learns on those.
SILENT_BLOCK = 7
# Data blocks between carriers, as (first data block, data blocks)
RETURN_CASES = [(0, 2), (4, 2), (4, 3)]
# Carrier blocks 0 and 1, data blocks 2 to 4 and 6 to 8, and block 5 neither
NEITHER_BLOCK = 5
# Carrier blocks 0 and 1, data blocks 2 and 3, blocks 4 to 6 neither and a carrier after them
THIRD_DATA_START = 2
# Data blocks 0 to 2 and a carrier from symbol 48 on, with the early load on symbol 49
LOADED_DATA_BLOCKS = 3
# The hold bursts keep their carrier up to tracked symbol 399 before the UW, or up to 330
HOLD_UW_SYMBOL = 400
HOLD_CARRIER_END = 330
# The seeded burst's carrier jumps by 0.3 cycle at the start of tracked symbol 337, so the
# reference closes on it and is stale by the UW, whose own rotation then reads one step off. The
# bench's stand-in for the carrier loop seeds the reference where the receiver's follow blocks are
# clean.
SEED_JUMP_SYMBOL = 337
SEED_JUMP = 0.3
# Rotation 1 and the jump put the UW at rotation 2 against the bench's NCO, so its peak lies on
# the symbol alignment, where the bench expects the confirmation
SEED_ROTATION = 1
PUNCTURE_KEPT = {0: [2], 1: [2, 1], 2: [2, 1, 1], 3: [2, 1, 1, 1, 1], 4: [2, 1, 1, 1, 1, 1, 1]}
# A UW miss burst is redrawn while the floating-point receiver's UW search, run on the records the
# testbench will drive, reaches this fraction of its threshold before the search ends. The unit's
# quantizer steps by 4/3 or 3/2 while its level settles, and on these bursts its peaks came out up
# to a fifth above the receiver's, so the margin keeps the expected miss clear of both.
MISS_MARGIN = 0.75
MISS_ATTEMPTS = 20


def raised_cosine(t):
    t = np.asarray(t, dtype=float)
    denominator = 1 - (2 * ROLL_OFF * t) ** 2
    singular = np.abs(denominator) < 1e-9
    value = np.sinc(t) * np.cos(np.pi * ROLL_OFF * t) / np.where(singular, 1, denominator)
    return np.where(singular, np.pi / 4 * np.sinc(1 / (2 * ROLL_OFF)), value)


def root_raised_cosine(sps=4):
    t = np.arange(-SPAN * sps, SPAN * sps + 1) / sps
    b = ROLL_OFF
    taps = np.empty_like(t)
    for index, x in enumerate(t):
        if abs(x) < 1e-12:
            taps[index] = 1 - b + 4 * b / np.pi
        elif abs(abs(x) - 1 / (4 * b)) < 1e-9:
            taps[index] = b / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * b)) +
                                            (1 - 2 / np.pi) * np.cos(np.pi / (4 * b)))
        else:
            taps[index] = (np.sin(np.pi * x * (1 - b)) + 4 * b * x * np.cos(np.pi * x * (1 + b))) / (
                np.pi * x * (1 - (4 * b * x) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def crc8(value, bits=32):
    crc = 0xFF
    for index in range(bits - 1, -1, -1):
        feedback = ((crc >> 7) & 1) ^ ((value >> index) & 1)
        crc = ((crc << 1) & 0xFF) ^ (0x07 if feedback else 0)
    return crc


def convolve_header(header40):
    """Rate 1/2 code of the header and its 6 tail bits, as +1/-1 halves, X to I and Y to Q."""
    bits = [(header40 >> (39 - index)) & 1 for index in range(40)] + [0] * 6
    state = 0
    halves = []
    for bit in bits:
        state = (bit << 6) | (state >> 1)
        for generator in (GEN_X, GEN_Y):
            halves.append(-1.0 if bin(state & generator).count('1') & 1 else 1.0)
    return np.array(halves)


def payload_symbols(rate, rs_code, kprime, depth):
    t = 8 if rs_code else 16
    n = 8 * depth * (kprime + 2 * t) + 6
    kept = PUNCTURE_KEPT[rate]
    period = len(kept)
    coded = sum(kept) * (n // period) + sum(kept[:n % period])
    return (coded + 1) // 2


def mcrb_toa_units(esn0_db):
    f = np.linspace(-1, 1, 40001)
    b = ROLL_OFF
    spectrum = np.where(np.abs(f) <= (1 - b) / 2, 1.0,
                        np.where(np.abs(f) <= (1 + b) / 2,
                                 0.5 * (1 + np.cos(np.pi / b * (np.abs(f) - (1 - b) / 2))), 0.0))
    xi = np.sum(f ** 2 * spectrum) / np.sum(spectrum)
    return 64 / np.sqrt(8 * np.pi ** 2 * xi * 64 * 10 ** (esn0_db / 10))


def round_away(value):
    """Nearest integer with halves away from zero, as SystemVerilog converts a real."""
    return int(np.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def search_records(samples_i, samples_q, start, phase16, nco24, visits):
    """The five derotated interpolants of each search visit as the testbench's demodulator makes
    them. Visit k has tau = start + 2 + 4k on the sample grid, so the interpolants are the samples
    themselves, and its NCO phase steps by the top 16 bits of the frequency."""
    records = []
    step = nco24 >> 8
    for k in range(visits):
        tau = start + 2 + 4 * k
        phase = (phase16 + k * step) % 65536 / 65536.0
        values = []
        for point in range(5):
            sample = complex(samples_i[tau + point - 1], samples_q[tau + point - 1])
            turned = sample * np.exp(-2j * np.pi * (phase + (point - 1) * nco24 / float(1 << 26)))
            values.append(complex(round_away(turned.real), round_away(turned.imag)))
        records.append(values)
    return records


def miss_peak(s, halves, samples_i, samples_q, start, phase16):
    """Largest UW metric of the receiver's search on a UW miss burst, in units of its threshold,
    over the candidates that the early end rules on the sent values leave."""
    first_tracked = s.detect_offset + TRACK_START // 4
    trigger = early_miss(halves, first_tracked)[0]
    visits = (len(samples_i) - start - 8) // 4
    last = visits if trigger is None else min(trigger, visits)
    if last <= bdm_receiver.FIRST_VISIT:
        return 0.0
    search = bdm_receiver.UwSearch(s.uw)
    freq24 = int(round(s.freq * (1 << 24)))
    records = search_records(samples_i, samples_q, start, phase16, freq24, last)
    for k, values in enumerate(records):
        search.add(values, start + 2 + 4 * k, k)
    metrics, _ = search.metrics()
    strength = np.abs(metrics).reshape(8, -1)[:, bdm_receiver.FIRST_VISIT:last]
    return float(strength.max()) / (64.0 * bdm_receiver.WINDOW_AMPLITUDE)


def reference_seeds(s, samples_i, samples_q, start, phase16, index):
    """Preamble reference seeds of a seeded hold burst as (tracked symbol, angle in 2^-13 cycle),
    from the receiver's follow blocks on the records the testbench will drive, up to the UW
    candidate. The receiver's own reference must then give the UW its sent rotation, and without
    the seeds another one, or the case does not stand for the seed."""
    visits = HOLD_UW_SYMBOL + UW_SYMBOLS + 4
    freq24 = int(round(s.freq * (1 << 24)))
    records = search_records(samples_i, samples_q, start, phase16, freq24, visits)
    search = bdm_receiver.UwSearch(s.uw)
    for k, values in enumerate(records):
        search.add(values, start + 2 + 4 * k, k)
    found = search.find(end=visits - 1)
    if found is None:
        raise SystemExit('scenario %d: the receiver finds no UW' % index)
    candidate = found[0]

    # The bench's records come at its NCO, which has no loop, so the reference takes no step off
    follow = bdm_receiver.Tracker([0.0] * 8, 0, 0.0)
    plain = bdm_receiver.PreambleReference()
    seeded = bdm_receiver.PreambleReference()
    seeds = []
    for k, values in enumerate(records[:candidate + 1]):
        if k < bdm_receiver.AMPLITUDE_SYMBOLS:
            step = 2.0 ** min(int(k + 1).bit_length() - 1, bdm_receiver.AMPLITUDE_SHIFT_MAX)
            follow.amplitude += (abs(values[1].real) + abs(values[3].imag) - follow.amplitude) / step
        follow.follow_carrier(k, values[1])
        plain.add(values[1], k, 0.0)
        seeded.add(values[1], k, 0.0)
        if follow.follow_seed is not None:
            angle = int(round(follow.follow_seed * 8192)) % 8192
            seeds.append((k, angle))
            seeded.reseed(angle / 8192.0)
            follow.follow_seed = None

    def rotation(reference):
        _, alignment, _, sign, _, theta, theta_half = found
        uw_rotation = {(0, 1.0): 0, (1, 1.0): 1, (0, -1.0): 2, (1, -1.0): 3}[(alignment, sign)]
        drift = bdm_receiver.wrap((theta - theta_half) / (2.0 * np.pi))
        turn = uw_rotation / 4.0 + theta / (2.0 * np.pi) - reference.phase - 2.0 * drift
        return int(np.floor(4.0 * turn + 0.5)) % 4 if reference.usable() else uw_rotation

    if rotation(seeded) != s.rotation or rotation(plain) == s.rotation or not seeds:
        raise SystemExit('scenario %d: rotation %d with the seeds and %d without, sent %d' %
                         (index, rotation(seeded), rotation(plain), s.rotation))
    return seeds


class Scenario:
    pass


def busy_data(rng, count):
    """Random +1/-1 halves whose rails change sign with probability BUSY_FLIP."""
    flips = rng.random((count, 2)) < BUSY_FLIP
    flips[0] = rng.random(2) < 0.5
    rails = np.where(np.cumsum(flips, axis=0) % 2 == 1, -1.0, 1.0)
    return rails.reshape(-1)


def block_kind(block, margin=1.0):
    """Data, carrier or neither (1, 2, 0) for a block of sent values. With a margin below 1 a block
    only counts as data or as a carrier when it is clearly one."""
    spread = np.sum(np.abs(np.sum(block, axis=0)))
    magnitude = np.sum(np.abs(block))
    if 2 * spread < margin * magnitude:
        return 1
    if 4 * spread >= (3 + (1 - margin)) * magnitude and magnitude > 0:
        return 2
    return 0


def early_miss(halves, first, margin=1.0):
    """The early end rules on the sent values from burst symbol first on: the tracked symbol of
    the first early end (or None) and the data blocks since the start or the last carrier block
    after every symbol, for a search without an early load of the carrier loop."""
    values = halves[2 * first:].reshape(-1, 2)
    runs, run, seen, quiet, quiet_carrier, trigger = [], 0, 0, 0, False, None
    for k in range(len(values)):
        if k % BLOCK_SYMBOLS == BLOCK_SYMBOLS - 1:
            kind = block_kind(values[k + 1 - BLOCK_SYMBOLS:k + 1], margin)
            if kind == 1:
                run, seen, quiet, quiet_carrier = run + 1, seen + 1, 0, False
            else:
                quiet += 1
            if kind == 2:
                run, quiet_carrier = 0, True
            quiet_end = quiet == QUIET_BLOCKS or (quiet == CARRIER_QUIET_BLOCKS and quiet_carrier)
            if trigger is None and ((kind == 1 and run == DATA_BLOCKS) or
                                    (kind != 1 and seen >= SEEN_BLOCKS and quiet_end)):
                trigger = k
        runs.append(run)
    return trigger, runs


def unbalanced_block():
    """A block that is neither data nor a carrier: I constant and Q balanced but for four
    symbols, so that A = 5/8 M."""
    rails = np.ones((BLOCK_SYMBOLS, 2))
    rails[4:, 1] = np.tile([-1.0, 1.0], (BLOCK_SYMBOLS - 4) // 2)
    return rails.reshape(-1)


def fill_data(rng, halves, first, start, stop):
    """Busy data on tracked symbols start to stop - 1, drawn until every block inside that span
    is clearly a data block."""
    for attempt in range(100):
        halves[2 * (first + start):2 * (first + stop)] = busy_data(rng, stop - start)
        whole = stop // BLOCK_SYMBOLS * BLOCK_SYMBOLS
        values = halves[2 * first:2 * (first + whole)].reshape(-1, BLOCK_SYMBOLS, 2)
        blocks = values[(start + BLOCK_SYMBOLS - 1) // BLOCK_SYMBOLS:]
        sums = np.sum(np.abs(np.sum(blocks, axis=1)), axis=1)
        if np.all(2 * sums < DATA_MARGIN * np.sum(np.abs(blocks), axis=(1, 2))):
            return
    raise SystemExit('no clear data blocks on tracked symbols %d to %d' % (start, stop - 1))


def make_burst(rng, scenario, max_depth):
    s = scenario
    first_tracked = s.detect_offset + TRACK_START // 4
    if s.outcome == UW_MISS:
        halves = np.ones(2 * (PREAMBLE + 420))
        tracked = len(halves) // 2 - first_tracked
        if s.kind == EARLY:
            fill_data(rng, halves, first_tracked, s.data_start, tracked)
        elif s.kind == SILENT:
            # Five data blocks, the silent one, which neither counts nor ends the run, and the
            # sixth data block right after it that ends the search
            data_from = first_tracked + (SILENT_BLOCK + 1 - DATA_BLOCKS) * BLOCK_SYMBOLS
            quiet_from = first_tracked + SILENT_BLOCK * BLOCK_SYMBOLS - 2
            quiet_to = quiet_from + BLOCK_SYMBOLS + 4
            before = SILENT_BLOCK * BLOCK_SYMBOLS - 1
            last = (SILENT_BLOCK + 2) * BLOCK_SYMBOLS - 1
            for attempt in range(100):
                halves[2 * data_from:] = busy_data(rng, len(halves) // 2 - data_from)
                halves[2 * quiet_from:2 * quiet_to] = 0.0
                trigger, runs = early_miss(halves, first_tracked, DATA_MARGIN)
                if runs[before] == DATA_BLOCKS - 1 and trigger == last:
                    break
            else:
                raise SystemExit('no data run around the silent block')
        elif s.kind == RETURN:
            # Data blocks between two carriers, all on block bounds
            start = s.data_start * BLOCK_SYMBOLS
            fill_data(rng, halves, first_tracked, start, start + s.data_blocks * BLOCK_SYMBOLS)
        elif s.kind == NEITHER:
            fill_data(rng, halves, first_tracked, 2 * BLOCK_SYMBOLS, tracked)
            neither = first_tracked + NEITHER_BLOCK * BLOCK_SYMBOLS
            halves[2 * neither:2 * (neither + BLOCK_SYMBOLS)] = unbalanced_block()
        elif s.kind == THIRD:
            start = THIRD_DATA_START * BLOCK_SYMBOLS
            fill_data(rng, halves, first_tracked, start, start + 2 * BLOCK_SYMBOLS)
            for block in range(THIRD_DATA_START + 2, THIRD_DATA_START + 5):
                at = first_tracked + block * BLOCK_SYMBOLS
                halves[2 * at:2 * (at + BLOCK_SYMBOLS)] = unbalanced_block()
        elif s.kind == LOADED:
            fill_data(rng, halves, first_tracked, 0, LOADED_DATA_BLOCKS * BLOCK_SYMBOLS)
        elif s.kind in (HOLD_DATA, HOLD_END):
            fill_data(rng, halves, first_tracked, HOLD_CARRIER_END + 1, tracked)
            # Every other block from the second whole block of data on
            block = HOLD_CARRIER_END // BLOCK_SYMBOLS + 2
            while s.kind == HOLD_END and (block + 1) * BLOCK_SYMBOLS <= tracked:
                at = first_tracked + block * BLOCK_SYMBOLS
                halves[2 * at:2 * (at + BLOCK_SYMBOLS)] = unbalanced_block()
                block += 2
        s.header40, s.symbols, s.header_signs, s.payload_signs = 0, 0, 0, 0
        return halves
    rate = int(rng.integers(5))
    rs_code = int(rng.integers(2))
    kprime = int(rng.integers(1, 17))
    depth = int(rng.integers(1, max_depth + 1))
    if s.esn0 is not None:
        kprime, depth = int(rng.integers(1, 9)), 1
    spare = int(rng.integers(1 << 17))
    if s.bad_field == 1:
        kprime = 0
    elif s.bad_field == 2:
        rate = int(rng.integers(5, 8))
    elif s.bad_field == 3:
        rs_code, kprime = 0, 230
    elif s.bad_field == 4:
        depth = max_depth + 1 if max_depth < 8 else 8
        if max_depth == 8:
            kprime = 0
    header = (rate << 29) | (rs_code << 28) | (kprime << 20) | (((depth - 1) & 7) << 17) | spare
    crc = crc8(header)
    if s.bad_field == 5:
        crc ^= 1 << int(rng.integers(8))
    s.header40 = (header << 8) | crc
    s.symbols = payload_symbols(rate, rs_code, kprime, depth) if rate <= 4 else 0
    header_halves = rng.choice([-1.0, 1.0], 2 * HEADER_SYMBOLS)
    if s.kind in (ANGLE, DRIFT):
        header_halves = convolve_header(s.header40)
    payload_count = s.symbols if s.symbols else 8
    payload_halves = rng.choice([-1.0, 1.0], 2 * payload_count)
    uw = np.array([-1.0 if (UW_PATTERNS[s.uw] >> (127 - j)) & 1 else 1.0 for j in range(128)])
    preamble = np.ones(2 * s.preamble)
    if s.kind == RUN:
        # The first header symbol turns both rails against the last UW symbol
        header_halves[0:2] = -uw[126:128]
        confirm = s.preamble + UW_SYMBOLS - first_tracked
        data_from = first_tracked + RUN_DATA_START
        for attempt in range(100):
            preamble[2 * data_from:] = busy_data(rng, s.preamble - data_from)
            sent = np.concatenate([preamble, uw, header_halves])
            trigger, runs = early_miss(sent, first_tracked)
            clear_trigger, clear_runs = early_miss(sent, first_tracked, DATA_MARGIN)
            if confirm % BLOCK_SYMBOLS == BLOCK_SYMBOLS - 1:
                good = clear_trigger == confirm
            else:
                good = ((trigger is None or trigger > confirm) and
                        runs[confirm] == clear_runs[confirm] == DATA_BLOCKS - 1)
            if good:
                break
        else:
            raise SystemExit('no data run for the UW confirmation on symbol %d' % confirm)
    s.header_signs = int(''.join('1' if v < 0 else '0' for v in header_halves), 2)
    s.payload_signs = int(''.join('1' if v < 0 else '0' for v in payload_halves), 2)
    return np.concatenate([preamble, uw, header_halves, payload_halves])


def synthesize(rng, scenario, halves, taps):
    s = scenario
    lead = s.lead_symbols
    nsym = len(halves) // 2
    length = 4 * (lead + nsym + 40)
    offsets = np.arange(-4 * SPAN, 4 * SPAN + 1) / 4.0
    # The UW and everything after it arrive turned by the rotation against the preamble's carrier.
    # A burst without a UW is turned as a whole.
    z = np.zeros(length, dtype=complex)
    whole = 1j ** s.rotation if s.outcome == UW_MISS else 1
    for first, last, turn in ((0, s.preamble, whole), (s.preamble, nsym, 1j ** s.rotation)):
        train_i = np.zeros(length)
        train_q = np.zeros(length)
        train_i[4 * lead + 4 * np.arange(first, last)] = halves[2 * first:2 * last:2]
        train_q[4 * lead + 4 * np.arange(first, last)] = halves[2 * first + 1:2 * last:2]
        i_rail = np.convolve(train_i, raised_cosine(offsets - s.eps))[4 * SPAN:4 * SPAN + length]
        q_rail = np.convolve(train_q, raised_cosine(offsets - s.eps - 0.5))[4 * SPAN:4 * SPAN + length]
        z += turn * s.amplitude * (i_rail + 1j * q_rail)
    if s.jump:
        z[s.jump_sample:] *= np.exp(2j * np.pi * s.jump)
    if s.esn0 is not None:
        sigma = s.amplitude / np.sqrt(10 ** (s.esn0 / 10))
        noise = rng.normal(0, sigma, length + len(taps)) + 1j * rng.normal(0, sigma, length + len(taps))
        z = z + np.convolve(noise, taps, mode='same')[:length]
    z = z * np.exp(2j * np.pi * (s.freq * np.arange(length) / 4 + s.channel_phase))
    samples_i = np.clip(np.round(z.real), -2047, 2047).astype(int)
    samples_q = np.clip(np.round(z.imag), -2047, 2047).astype(int)
    return samples_i, samples_q


def plan(rng, channels, max_depth):
    scenarios = []

    def add(channel, outcome, esn0=None, event=NONE, where=AT_NONE, bad_field=0, twin=-1,
            kind=PLAIN, eps=None, angle=None, freq=None, drift=0.0, data_start=0,
            detect_offset=None, data_blocks=0):
        s = Scenario()
        s.drift = drift
        s.jump, s.jump_sample = 0.0, 0
        s.data_start, s.fixed_detect, s.data_blocks = data_start, detect_offset, data_blocks
        s.channel, s.outcome, s.esn0, s.event, s.where, s.bad_field, s.twin = (
            channel, outcome, esn0, event, where, bad_field, twin)
        s.kind, s.sweep_eps, s.angle, s.fixed_freq = kind, eps, angle, freq
        scenarios.append(s)

    # Identical twins first on channels 0 and 1
    add(0, OK, twin=0)
    add(1, OK, twin=0)
    for channel in range(2, channels):
        add(channel, OK)
    specials = [
        (HDR_FAIL, NONE, AT_NONE, 5), (HDR_FAIL, NONE, AT_NONE, 1), (HDR_FAIL, NONE, AT_NONE, 2),
        (HDR_FAIL, NONE, AT_NONE, 3), (HDR_FAIL, NONE, AT_NONE, 4),
        (TRUNCATED, LOCK, AT_HEADER, 0), (TRUNCATED, LOCK, AT_WAIT, 0),
        (TRUNCATED, LOCK, AT_PAYLOAD, 0), (TRUNCATED, FLUSH, AT_HEADER, 0),
        (TRUNCATED, FLUSH, AT_WAIT, 0), (TRUNCATED, FLUSH, AT_PAYLOAD, 0),
        # A carrier without a UW, whose search holds until 112 symbols after its last carrier block
        (QUIET, FLUSH, AT_PREAMBLE, 0), (UW_MISS, NONE, AT_NONE, 0),
        # Header result held past the next burst's header, which must still decode
        (TRUNCATED, FLUSH, AT_WAIT_HELD, 0),
    ]
    for index, (outcome, event, where, bad) in enumerate(specials):
        add(index % channels, outcome, event=event, where=where, bad_field=bad)
    for index in range(4 * channels):
        add(index % channels, OK)
    for esn0 in (10.0, 6.0):
        for index in range(64):
            add(index % channels, OK, esn0=esn0)
    # Later additions go last, so that the bursts above keep their random draws
    for step in range(SWEEP_STEPS):
        add(step % channels, OK, kind=SWEEP, eps=step / SWEEP_STEPS)
    for repeat in range(ANGLE_REPEATS):
        for index, degrees in enumerate(ANGLE_DEGREES):
            add((repeat * len(ANGLE_DEGREES) + index) % channels, OK, esn0=ANGLE_ESN0, kind=ANGLE,
                angle=degrees)

    # Coarse frequency at both ends of the widest range, 32 bins plus the parabola's half bin
    for index, sign in enumerate((1, -1)):
        add(index % channels, OK, freq=sign * 32.4 / 128)
    for index, (esn0, drift) in enumerate(DRIFT_CASES):
        add(index % channels, OK, esn0=esn0, kind=DRIFT, drift=drift)

    # Early UW miss: data after a carrier, a carrier with one rail near zero, a UW after a data run
    for index, (data_start, esn0, eps) in enumerate(EARLY_CASES):
        add(index % channels, UW_MISS, esn0=esn0, kind=EARLY, eps=eps, data_start=data_start)
    for index, (esn0, degrees) in enumerate(ONE_RAIL_CASES):
        add((index + 4) % channels, UW_MISS, esn0=esn0, kind=ONE_RAIL, angle=degrees)
    for index, detect_offset in enumerate(RUN_DETECT_OFFSETS):
        add((index + 2) % channels, OK, kind=RUN, eps=0.5, detect_offset=detect_offset)
    add(7 % channels, UW_MISS, kind=SILENT, eps=0.5)

    # Second rule, a block that is neither, and the hold past the last candidate
    for index, (data_start, data_blocks) in enumerate(RETURN_CASES):
        add(index % channels, UW_MISS, kind=RETURN, data_start=data_start, data_blocks=data_blocks)
    add(3 % channels, UW_MISS, kind=NEITHER)
    add(4 % channels, OK, kind=HOLD_UW, eps=0.5)
    add(5 % channels, UW_MISS, kind=HOLD_DATA)
    add(6 % channels, UW_MISS, kind=HOLD_END)
    add(1 % channels, OK, kind=HOLD_SEED, eps=0.5)
    add(2 % channels, UW_MISS, kind=THIRD)
    add(3 % channels, UW_MISS, kind=LOADED)
    return scenarios


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--channels', type=int, default=8)
    parser.add_argument('--depth', type=int, default=4)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    taps = root_raised_cosine()
    scenarios = plan(rng, args.channels, args.depth)
    channel_count = [0] * args.channels
    sample_offset = 0
    twin_cache = {}
    all_i, all_q = [], []
    lines = []
    seeds = []
    for index, s in enumerate(scenarios):
        if s.twin in twin_cache:
            template = twin_cache[s.twin]
            for name in ('lead_symbols', 'eps', 'uw', 'rotation', 'amplitude', 'freq', 'channel_phase',
                         'residual', 'detect_offset', 'sym_rate', 'preamble'):
                setattr(s, name, getattr(template, name))
        else:
            s.lead_symbols = int(rng.integers(20, 40))
            s.eps = float(rng.uniform(0, 1))
            s.uw = int(rng.integers(4))
            s.rotation = int(rng.integers(4))
            s.amplitude = float(rng.uniform(128, 1024))
            s.freq = int(rng.integers(-6554, 6554)) / 65536.0
            s.channel_phase = float(rng.uniform(0, 1))
            s.residual = float(rng.uniform(-0.01, 0.01))
            s.detect_offset = int(rng.integers(4, 20))
            s.sym_rate = int(rng.integers(64000, 512001))
            if s.kind == SWEEP:
                s.eps = s.sweep_eps
                s.uw = int(round(s.eps * SWEEP_STEPS)) % 4
                s.rotation = int(round(s.eps * SWEEP_STEPS)) // 4 % 4
            elif s.kind == ANGLE or s.kind == ONE_RAIL:
                s.residual = s.angle / 360.0
            elif s.kind in (EARLY, RETURN, NEITHER, HOLD_DATA, HOLD_END, THIRD, LOADED):
                s.eps = s.sweep_eps if s.sweep_eps is not None else float(rng.uniform(0.3, 0.7))
            elif s.kind == SILENT:
                s.eps = s.sweep_eps
            elif s.kind == RUN:
                s.eps, s.uw, s.rotation = s.sweep_eps, RUN_UW, 0
                s.detect_offset = s.fixed_detect
            elif s.kind in (HOLD_UW, HOLD_SEED):
                s.eps = s.sweep_eps
                if s.kind == HOLD_SEED:
                    s.rotation = SEED_ROTATION
            # The hold burst's preamble reaches from its start to tracked symbol 399
            s.preamble = PREAMBLE
            if s.kind in (HOLD_UW, HOLD_SEED):
                s.preamble = s.detect_offset + TRACK_START // 4 + HOLD_UW_SYMBOL
            if s.fixed_freq is not None:
                s.freq = s.fixed_freq
        detect = 4 * (s.lead_symbols + s.detect_offset)
        start = detect + TRACK_START
        tau0 = start + 2
        # With a drift the NCO runs that much fast and meets the carrier's phase less the
        # residual at the middle of the UW
        uw_end = 4 * (s.lead_symbols + s.eps + s.preamble + 63)
        drift24 = int(round(s.drift * (1 << 24)))
        drift_offset = drift24 / float(1 << 24) * (uw_end - 4 * 31.5 - tau0) / 4
        phase0 = (s.freq * tau0 / 4 + s.channel_phase - s.residual - drift_offset) % 1.0
        phase16 = int(round(phase0 * 65536)) % 65536
        if s.twin in twin_cache:
            template = twin_cache[s.twin]
            for name in ('header40', 'symbols', 'header_signs', 'payload_signs'):
                setattr(s, name, getattr(template, name))
            samples_i, samples_q = template.samples
        else:
            if s.kind == HOLD_SEED:
                s.jump, s.jump_sample = SEED_JUMP, start + 4 * SEED_JUMP_SYMBOL
            halves = make_burst(rng, s, args.depth)
            samples_i, samples_q = synthesize(rng, s, halves, taps)
            if s.kind == HOLD_SEED:
                for symbol, angle in reference_seeds(s, samples_i, samples_q, start, phase16, index):
                    seeds.append('%d %d %d' % (index, symbol, angle))
            # Redraws come from a generator of their own, so the bursts after keep their draws
            attempt = 0
            while (s.outcome == UW_MISS and
                   miss_peak(s, halves, samples_i, samples_q, start, phase16) >= MISS_MARGIN):
                attempt += 1
                if attempt > MISS_ATTEMPTS:
                    raise SystemExit('scenario %d: no draw that the receiver misses clearly' % index)
                redraw = np.random.default_rng([args.seed, index, attempt])
                halves = make_burst(redraw, s, args.depth)
                samples_i, samples_q = synthesize(redraw, s, halves, taps)
            if s.twin >= 0:
                s.samples = (samples_i, samples_q)
                twin_cache[s.twin] = s
        base = channel_count[s.channel] if s.twin < 0 else 0
        if s.twin >= 0 and channel_count[s.channel] != 0:
            raise SystemExit('twin scenarios must come first on their channels')
        last_q = uw_end + 4 * (HEADER_SYMBOLS + s.symbols) + 2
        end_cursor = int(np.floor(last_q + 0.5)) + 1
        end_exact = int(abs((last_q % 1.0) - 0.5) > 0.2)
        freq24 = int(round(s.freq * (1 << 24)))
        freq_hz = (freq24 * s.sym_rate) >> 24
        esn0 = 0.0 if s.esn0 is None else s.esn0
        mcrb = mcrb_toa_units(esn0) if s.esn0 is not None else 0.0
        lines.append(' '.join(str(v) for v in [
            s.channel, s.outcome, s.event, s.where, sample_offset, len(samples_i), base, start,
            base + detect, s.uw, s.rotation, freq24, phase16, s.sym_rate,
            '%010x' % s.header40, s.symbols, int(round(16 * (base + uw_end) * 1000)),
            int(s.esn0 is not None), int(esn0), int(round(s.amplitude)), base + end_cursor, end_exact,
            freq_hz, int(round(mcrb * 1000)), s.twin, s.kind, int(round(s.residual * 1e6)),
            '%024x' % s.header_signs, '%x' % s.payload_signs, drift24,
            int(round(drift_offset * 1e6)), int(round(s.jump * 1e6))]))
        channel_count[s.channel] += len(samples_i)
        sample_offset += len(samples_i)
        all_i.append(samples_i)
        all_q.append(samples_q)
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, 'scenarios.txt'), 'w') as handle:
        handle.write('%d\n' % len(lines))
        handle.write('\n'.join(lines) + '\n')
    with open(os.path.join(args.out, 'seeds.txt'), 'w') as handle:
        handle.write('%d\n' % len(seeds))
        handle.write(''.join(line + '\n' for line in seeds))
    samples = np.stack([np.concatenate(all_i), np.concatenate(all_q)], axis=1)
    with open(os.path.join(args.out, 'samples.txt'), 'w') as handle:
        handle.write('%d\n' % len(samples))
        np.savetxt(handle, samples, fmt='%d')


if __name__ == '__main__':
    main()
