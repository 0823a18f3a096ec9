#!/usr/bin/env python3
"""OQPSK bursts and expected values for the demodulator unit test."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
import bdm_receiver  # noqa: E402

SPS = 4
OVERSAMPLE = 32
PREAMBLE = 256
UW_SYMBOLS = 64
DATA_START = PREAMBLE + UW_SYMBOLS
LEAD = 24
TAIL = 16
ROLLOFF = 0.35
SPAN = 12
TRACK_START = 544
ENTRY_SYMBOLS = 32
HEADER_SYMBOLS = 46
SWEEP_BURSTS = 128
SWEEP_ESN0 = (12.0, 16.0, 20.0, 24.0)
HEADER_BURSTS = 32
HEADER_ESN0 = (8.0, 10.0, 12.0, 14.0)
HEADER_OFFSET = 0.03
LATE_SWEEP_DETECT = (0, 8, 16, 24, 32, 40, 50, 60, 70, 80, 90, 100, 105, 110, 115, 119)
LATE_SWEEP_ESN0 = (None, 10.0)
# Carrier follow: tracking starts on one carrier, which after FOLLOW_FIRST tracked symbols gives
# way at the minimum guard to another carrier FOLLOW_SYMBOLS long
FOLLOW_FIRST = 360
FOLLOW_GUARD = 8
FOLLOW_SYMBOLS = 400
FOLLOW_CHECK_FIRST = 98
# Smallest distance of a receiver's follow test from its threshold in a follow channel
FOLLOW_MARGIN = 0.03
UW_PATTERNS = [
    'ab21157a2776f66a70887c31234cdbab',
    '464fde2cc82c35abc31fc5fc440d9f44',
    '33e055da6898e5c16f2c92bbec598335',
    '586e4bfc8e815c31253e6a25e37d0ba6',
]


def rrc(samples_per_symbol):
    t = np.arange(-SPAN * samples_per_symbol, SPAN * samples_per_symbol + 1) / samples_per_symbol
    h = np.empty_like(t)
    for k, x in enumerate(t):
        if abs(x) < 1e-12:
            h[k] = 1 - ROLLOFF + 4 * ROLLOFF / np.pi
        elif abs(abs(4 * ROLLOFF * x) - 1) < 1e-12:
            h[k] = ROLLOFF / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * ROLLOFF)) +
                                           (1 - 2 / np.pi) * np.cos(np.pi / (4 * ROLLOFF)))
        else:
            h[k] = (np.sin(np.pi * x * (1 - ROLLOFF)) + 4 * ROLLOFF * x * np.cos(np.pi * x * (1 + ROLLOFF))) / \
                (np.pi * x * (1 - (4 * ROLLOFF * x) ** 2))
    return h


def uw_bits(select):
    bits = [int(c) for c in bin(int(UW_PATTERNS[select], 16))[2:].zfill(2 * UW_SYMBOLS)]
    return np.array(bits[0::2]), np.array(bits[1::2])


def lagrange(y, position):
    base = int(np.floor(position))
    mu = position - base
    xm1, x0, x1, x2 = y[base - 1:base + 3]
    c1 = -xm1 / 3 - x0 / 2 + x1 - x2 / 6
    c2 = xm1 / 2 - x0 + x1 / 2
    c3 = -xm1 / 6 + x0 / 2 - x1 / 2 + x2 / 6
    return x0 + mu * (c1 + mu * (c2 + mu * c3))


def transmit(a, b, t0, total, freq, phase):
    """Pulses at 32 times the sample rate, I at t0 + 4n and Q half a symbol later, on the carrier."""
    symbols = len(a)
    fine = np.zeros(total * OVERSAMPLE, complex)
    start = int(round(t0 * OVERSAMPLE))
    step = SPS * OVERSAMPLE
    fine[start + np.arange(symbols) * step] += 1 - 2 * a
    fine[start + np.arange(symbols) * step + step // 2] += 1j * (1 - 2 * b)
    h = rrc(SPS)
    h_fine = rrc(SPS * OVERSAMPLE)
    h_fine *= h[len(h) // 2] / h_fine[len(h_fine) // 2]
    tx = np.convolve(fine, h_fine / np.sqrt(np.sum(h ** 2)), 'same')[::OVERSAMPLE]
    n = np.arange(total)
    return tx * np.exp(2j * np.pi * (freq * n / SPS + phase))


def receive(rng, tx, config):
    """Noise, receive RRC and 12-bit quantization."""
    total = len(tx)
    if config['esn0'] is not None:
        sigma = np.sqrt(10 ** (-config['esn0'] / 10))
        tx = tx + sigma * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
    h = rrc(SPS)
    y = np.convolve(tx, h / np.sqrt(np.sum(h ** 2)), 'same') * config['amplitude']
    return np.clip(np.round(y.real), -2048, 2047) + 1j * np.clip(np.round(y.imag), -2048, 2047)


def make_follow_channel(rng, config):
    """Preamble symbols on one carrier up to tracked symbol FOLLOW_FIRST, or the channel's own
    end, and where the channel has them random data symbols on the same carrier, then after the
    guard another carrier with its own phase, timing and level. Where the channel has one, the
    next carrier's UW and random data follow its preamble, and the frame sync stand-in never
    finds that UW."""
    first = config['detect_symbols'] + TRACK_START // SPS + config.get('follow_first', FOLLOW_FIRST)
    first_data = config.get('first_data', 0)
    symbols = first + first_data + FOLLOW_GUARD + FOLLOW_SYMBOLS
    total = (LEAD + symbols + TAIL) * SPS
    t0 = LEAD * SPS + config['delay']
    first_a = np.concatenate([np.zeros(first, int), rng.integers(0, 2, first_data)])
    first_b = np.concatenate([np.zeros(first, int), rng.integers(0, 2, first_data)])
    tx = transmit(first_a, first_b, t0, total, config['freq'], config['phase'])
    t_next = t0 + SPS * (first + first_data + FOLLOW_GUARD) + config['next_delay']
    next_a = np.zeros(FOLLOW_SYMBOLS, int)
    next_b = np.zeros(FOLLOW_SYMBOLS, int)
    if config.get('next_preamble') is not None:
        uw_start = config['next_preamble']
        next_a[uw_start:uw_start + UW_SYMBOLS], next_b[uw_start:uw_start + UW_SYMBOLS] = \
            uw_bits(config['uw_select'])
        data = FOLLOW_SYMBOLS - uw_start - UW_SYMBOLS
        next_a[uw_start + UW_SYMBOLS:] = rng.integers(0, 2, data)
        next_b[uw_start + UW_SYMBOLS:] = rng.integers(0, 2, data)
    tx = tx + config['next_level'] * transmit(next_a, next_b, t_next, total, config['next_freq'],
                                              config['next_phase'])
    zeros = np.zeros(symbols, int)
    return receive(rng, tx, config), zeros, zeros, t0, 0


class FollowProbe(bdm_receiver.Tracker):
    """The receiver's tracker, keeping how far each follow test that decides lies from its
    threshold, as a fraction of the threshold"""

    def __init__(self, *args):
        super().__init__(*args)
        self.margins = []

    def follow_half_end(self):
        level = abs(self.follow_sum)
        share = level / max(bdm_receiver.FOLLOW_FRACTION * self.follow_magnitude, 1e-9) - 1.0
        floor = level / (bdm_receiver.FOLLOW_FLOOR * bdm_receiver.FOLLOW_HALF_SYMBOLS *
                         self.amplitude / np.sqrt(2.0)) - 1.0
        if floor >= 0.0:
            self.margins.append(abs(share))
        if share >= 0.0:
            self.margins.append(abs(floor))
        return super().follow_half_end()

    def follow_block(self, first, second):
        levels = [first[1], second[1]]
        if first[2] and second[2]:
            self.margins.append(abs(min(levels) / (bdm_receiver.FOLLOW_FRACTION * max(levels)) - 1.0))
            four = levels + self.follow_levels
            if min(levels) >= bdm_receiver.FOLLOW_FRACTION * max(levels) and len(four) == 4:
                self.margins.append(abs(min(four) / (bdm_receiver.FOLLOW_FRACTION * max(four)) - 1.0))
        super().follow_block(first, second)


def follow_expected(y, config):
    """Total loop frequency of the floating-point receiver on the same samples, in 2^-24 cycle per
    symbol, after the load and after every block from the early follow start on, keyed by the
    record's symbol count, with the preamble reference seed that the receiver takes on that
    symbol (its block angle in 2^-24 cycle, 1/8 cycle after the load, or None after a block that
    is not clean) and the
    receiver's NCO phase after that symbol in 2^-24 cycle. Frame sync
    has seen a data block from the channel's data_block symbol on. Also the smallest margin of a
    follow test, and the symbol count of the last point before symbol 305 where the receiver
    started following early, or -1."""
    detect = LEAD * SPS + SPS * config['detect_symbols']
    coarse = round((config['freq'] + config['residual']) * 2 ** 24) / 2 ** 24
    tracker = FollowProbe(y.tolist(), detect, coarse)
    data_block = config.get('data_block', -1)
    expected = []
    early = False
    reach = -1
    while tracker.fits():
        tracker.data_block_seen = 0 <= data_block <= tracker.count
        tracker.update(tracker.record())
        k = tracker.count - 1
        early = early or (tracker.following and k < bdm_receiver.FOLLOW_START)
        seed = tracker.follow_seed
        tracker.follow_seed = None
        # The load of the preamble estimate opens the reference at the NCO's preamble point
        if k == bdm_receiver.LOAD_SYMBOL and tracker.loaded:
            seed = 0.125
        if k + 1 == FOLLOW_CHECK_FIRST or bdm_receiver.FOLLOW_START_EARLY < k and \
                (k - bdm_receiver.FOLLOW_START) % bdm_receiver.FOLLOW_BLOCK_SYMBOLS == 0:
            seed_units = None if seed is None else int(round(seed * 2 ** 24)) % 2 ** 24
            expected.append((tracker.count, int(round((coarse + tracker.freq) * 2 ** 24)), seed_units,
                             int(round(tracker.phase * 2 ** 24)) % 2 ** 24))
            if early and k <= bdm_receiver.FOLLOW_START:
                reach = tracker.count
    return expected, min(tracker.margins, default=1.0), reach


def error_start(config):
    return DATA_START + (ENTRY_SYMBOLS if config.get('kick', 0.0) != 0.0 else 0)


def make_channel(rng, config):
    """Transmit RRC, carrier offset, noise, receive RRC, quantize to 12 bits."""
    a_uw, b_uw = uw_bits(config['uw_select'])
    data = config['data_symbols']
    a = np.concatenate([np.zeros(PREAMBLE, int), a_uw, rng.integers(0, 2, data)])
    b = np.concatenate([np.zeros(PREAMBLE, int), b_uw, rng.integers(0, 2, data)])
    if config['run_end'] >= 0:
        a[DATA_START + HEADER_SYMBOLS:config['run_end']] = config['constant_bit']
        b[DATA_START + HEADER_SYMBOLS:config['run_end']] = config['constant_bit']
    symbols = len(a)
    total = (LEAD + symbols + TAIL) * SPS
    t0 = LEAD * SPS + config['delay']
    tx = transmit(a, b, t0, total, config['freq'], config['phase'])
    if config['drop'] >= 0:
        tx[int(t0) + SPS * config['drop']:] = 0
    y_int = receive(rng, tx, config)

    # Reference receiver with the true timing and carrier. After a phase kick at the UW the
    # symbols of the entry gear are left out on both sides, the pull-in is checked on its own.
    # A burst with a constant run is counted up to the run's end. There the reference reads a
    # value less than 1/8 of the rail amplitude below zero as bit 0, as the testbench reads a
    # soft decision of 0, because with one symbol value throughout that bias no longer averages
    # out.
    errors = 0
    last = symbols if config['drop'] < 0 else config['drop']
    threshold = 0.0
    if config['run_end'] >= 0:
        last = config['run_end']
        threshold = -config['amplitude'] / 8
    for k in range(error_start(config), last):
        instant = t0 + SPS * k
        rotate = lambda t: np.exp(-2j * np.pi * (config['freq'] * t / SPS + config['phase']))
        i_value = (lagrange(y_int, instant) * rotate(instant)).real
        q_value = (lagrange(y_int, instant + 2) * rotate(instant + 2)).imag
        errors += int((i_value < threshold) != a[k]) + int((q_value < threshold) != b[k])
    return y_int, a, b, t0, errors


def header_reading(y, config, t0):
    """The reference receiver's Es/N0 estimate over the header symbols, pooled with its preamble
    moments, and the preamble moments' own reading. The header samples are taken at the true
    instants and the preamble ones at the block's instants before the UW (nominal from the
    tracking start), all derotated by the true carrier. The taps are seeded from the true
    frequency and the level of the 64 preamble symbols before the UW."""
    rotate = lambda t: np.exp(-2j * np.pi * (config['freq'] * t / SPS + config['phase']))

    def sample_at(instant):
        return ((lagrange(y, instant) * rotate(instant)).real,
                (lagrange(y, instant + 2) * rotate(instant + 2)).imag)

    def sample(k):
        return sample_at(t0 + SPS * k)

    preamble = [sample(k) for k in range(PREAMBLE - 64, PREAMBLE)]
    amplitude = np.mean([abs(i_value) + abs(q_value) for i_value, q_value in preamble])
    moments = bdm_receiver.PreambleMoments()
    tracked = LEAD * SPS + SPS * config['detect_symbols'] + TRACK_START + 2
    for k in range(bdm_receiver.PREAMBLE_FIRST, bdm_receiver.PREAMBLE_END):
        i_value, q_value = sample_at(tracked + SPS * k)
        moments.count += 1
        moments.sum_i += i_value
        moments.sum_q += q_value
        moments.square += i_value ** 2 + q_value ** 2
    estimator = bdm_receiver.EsN0Estimator(config['freq'], amplitude, moments)
    for k in range(DATA_START, DATA_START + HEADER_SYMBOLS):
        i_value, q_value = sample(k)
        estimator.update([0.0, complex(i_value, 0.0), 0.0, complex(0.0, q_value)], True, True)
    return estimator.value(config['freq']), moments.reading()


def draw_config(rng, data_symbols, freq, esn0, detect_symbols, residual=0.0023, kick=None):
    """One channel's random parameters. The callables draw in field order, so every set keeps its
    draws whatever its own ranges."""
    return dict(
        uw_select=int(rng.integers(0, 4)),
        data_symbols=data_symbols(),
        delay=float(rng.uniform(0, 4)),
        freq=freq(),
        residual=float(rng.uniform(-residual, residual)),
        phase=float(rng.uniform()),
        amplitude=float(rng.uniform(128, 1024)),
        esn0=esn0(),
        detect_symbols=detect_symbols(),
        drop=-1,
        flush=-1,
        run_end=-1,
        constant_bit=0,
        kick=0.0 if kick is None else kick(),
    )


def channel_configs(rng, channels):
    configs = []
    for _ in range(channels):
        configs.append(draw_config(
            rng,
            data_symbols=lambda: int(rng.integers(400, 600)),
            freq=lambda: float(rng.uniform(-0.05, 0.05)),
            esn0=lambda: float(rng.uniform(6, 16)),
            detect_symbols=lambda: int(rng.integers(8, 24)),
            residual=0.0012,
        ))

    # Fixed roles: clean, weakest, strong, noise-free, carrier drop, early flush
    roles = [
        dict(esn0=12.0),
        dict(esn0=4.0, data_symbols=1200, freq=-0.02),
        dict(esn0=20.0, freq=0.01, amplitude=1000.0),
        dict(esn0=None, freq=0.01, amplitude=200.0),
        dict(esn0=10.0, drop=DATA_START + 200),
        dict(esn0=8.0, flush=60),
    ]
    for channel, role in enumerate(roles[:channels]):
        configs[channel].update(role)
    return configs


def edge_configs(rng, channels):
    """Second set: offsets at the edge of the acquisition range and phase kicks at the UW."""
    configs = []
    for _ in range(channels):
        configs.append(draw_config(
            rng,
            data_symbols=lambda: int(rng.integers(400, 600)),
            freq=lambda: float(rng.uniform(-0.125, 0.125)),
            esn0=lambda: float(rng.uniform(6, 16)),
            detect_symbols=lambda: int(rng.integers(8, 24)),
            kick=lambda: float(rng.uniform(-40, 40)),
        ))

    # The FFT leaves up to 0.3 bin, kicks are in degrees
    roles = [
        dict(esn0=6.0, freq=0.125, residual=0.0023, kick=40.0),
        dict(esn0=6.0, freq=-0.125, residual=-0.0023, kick=-40.0),
        dict(esn0=6.0, freq=0.125, residual=-0.0023, kick=0.0),
        dict(esn0=6.0, freq=-0.125, residual=0.0023, kick=0.0),
        dict(esn0=None, freq=0.125, residual=0.0023, kick=0.0, amplitude=300.0),
        dict(esn0=None, freq=-0.125, residual=-0.0023, kick=0.0, amplitude=900.0),
        dict(esn0=24.0, freq=-0.125, residual=0.0023, kick=0.0),
        dict(esn0=6.0, freq=0.02, kick=-40.0, data_symbols=1000),
    ]
    for channel, role in enumerate(roles[:channels]):
        configs[channel].update(role)
    return configs


def coarse_configs(rng, channels):
    """Coarse frequency more than one FFT bin off, as a chain link can leave when its FFT window
    holds only part of the preamble. Tracking starts 20 to 50 symbols into the preamble."""
    configs = []
    for _ in range(channels):
        configs.append(draw_config(
            rng,
            data_symbols=lambda: int(rng.integers(400, 600)),
            freq=lambda: float(rng.uniform(-0.06, 0.06)),
            esn0=lambda: float(rng.uniform(6, 16)),
            detect_symbols=lambda: int(rng.integers(-116, -86)),
        ))
        configs[-1]['residual'] = float(rng.choice([-1, 1]) * rng.uniform(2.5, 7.6)) / 128

    # Offsets in FFT bins of 1/128 cycle per symbol
    roles = [
        dict(esn0=None, residual=1.3 / 128),
        dict(esn0=None, residual=-7.6 / 128),
        dict(esn0=10.0, residual=-1.3 / 128),
        dict(esn0=10.0, residual=5.0 / 128),
        dict(esn0=6.0, residual=2.5 / 128),
        dict(esn0=6.0, residual=-6.0 / 128),
        dict(esn0=4.0, residual=2.0 / 128, freq=0.125),
        dict(esn0=4.0, residual=4.0 / 128, freq=-0.125),
    ]
    for channel, role in enumerate(roles[:channels]):
        configs[channel].update(role)
    return configs


def late_configs(rng, channels):
    """Third set: detection late in the preamble, at the edge of the range."""
    configs = []
    for _ in range(channels):
        configs.append(draw_config(
            rng,
            data_symbols=lambda: int(rng.integers(300, 400)),
            freq=lambda: float(rng.choice([-1, 1]) * rng.uniform(0.1, 0.125)),
            esn0=lambda: float(rng.uniform(6, 12)),
            detect_symbols=lambda: int(rng.integers(0, 111)),
        ))

    # Detection at the preamble start, with block B half on the UW, with block B on UW symbols
    # 5 to 36, and with the UW found before the load symbol
    roles = []
    for detect in (0, 30, 60, 100):
        roles.append(dict(esn0=6.0, freq=0.125, residual=0.0023, detect_symbols=detect))
        roles.append(dict(esn0=6.0, freq=-0.125, residual=-0.0023, detect_symbols=detect))
    for channel, role in enumerate(roles[:channels]):
        configs[channel].update(role)
    return configs


def sweep_configs(rng, channels, first):
    """Es/N0 sweep at the edge of the range, four levels and both signs in turn."""
    configs = []
    for channel in range(channels):
        burst = first + channel
        configs.append(draw_config(
            rng,
            data_symbols=lambda: 400,
            freq=lambda: 0.125 if (burst // len(SWEEP_ESN0)) % 2 == 0 else -0.125,
            esn0=lambda: SWEEP_ESN0[burst % len(SWEEP_ESN0)],
            detect_symbols=lambda: int(rng.integers(8, 24)),
        ))
    return configs


def header_configs(rng, channels, first):
    """Small offsets, where the plain moments read right over the header and the equalized ones
    still read low from their taps' first updates."""
    configs = []
    for channel in range(channels):
        burst = first + channel
        configs.append(draw_config(
            rng,
            data_symbols=lambda: 400,
            freq=lambda: float(rng.uniform(-HEADER_OFFSET, HEADER_OFFSET)),
            esn0=lambda: HEADER_ESN0[burst % len(HEADER_ESN0)],
            detect_symbols=lambda: int(rng.integers(8, 24)),
        ))
    return configs


def constant_configs(rng, channels, depth, byte):
    """Payloads whose data bytes are all 0x00 or all 0xFF, at the longest rate 1/2 burst of the
    build. Both code to one constant symbol, which for 0x00 runs on through the zero parity and
    the tail. For 0xFF the run ends with the data and random symbols stand in for the parity.
    The header before the run is random too."""
    payload_bits = 8 * depth * 255 + 6
    run_bits = payload_bits if byte == 0x00 else 8 * depth * 223
    configs = []
    for _ in range(channels):
        configs.append(draw_config(
            rng,
            data_symbols=lambda: int(rng.integers(400, 1200)),
            freq=lambda: float(rng.uniform(-0.125, 0.125)),
            esn0=lambda: float(rng.uniform(6, 16)),
            detect_symbols=lambda: int(rng.integers(8, 24)),
        ))
        configs[-1]['run_end'] = DATA_START + configs[-1]['data_symbols']

    # Centre and both edges of the range, at 10 and 6 dB
    roles = [dict(esn0=esn0, freq=freq) for esn0 in (10.0, 6.0) for freq in (0.0, 0.125, -0.125)]
    for channel, role in enumerate(roles[:channels]):
        configs[channel].update(role)
        configs[channel]['data_symbols'] = HEADER_SYMBOLS + payload_bits
        configs[channel]['run_end'] = DATA_START + HEADER_SYMBOLS + run_bits
    for config in configs:
        config['constant_bit'] = 0 if byte == 0x00 else 1
    return configs


def follow_configs(rng, channels):
    """Carrier follow past the search's last candidate. The next carrier is up to 3.75 FFT bins
    (1/128 cycle per symbol) from the tracked one, at 0.9 to 1.25 of its level."""
    configs = []
    for _ in range(channels):
        config = draw_config(
            rng,
            data_symbols=lambda: 0,
            freq=lambda: float(rng.uniform(-0.09, 0.09)),
            esn0=lambda: float(rng.uniform(10, 16)),
            detect_symbols=lambda: int(rng.integers(8, 24)),
        )
        config.update(
            next_bins=float(rng.choice([-1, 1]) * rng.uniform(1.0, 3.25)),
            next_delay=float(rng.uniform(0, 4)),
            next_phase=float(rng.uniform()),
            next_level=float(rng.uniform(0.95, 1.25)),
        )
        configs.append(config)

    # Noise-free and 10 dB steps of either sign, one near the 4 bins at which a block turns by half
    # a cycle, and a new phase on the same carrier
    roles = [
        dict(esn0=None, next_bins=1.0),
        dict(esn0=None, next_bins=-2.0),
        dict(esn0=None, next_bins=3.0, next_level=0.9),
        dict(esn0=None, next_bins=-3.75),
        dict(esn0=10.0, next_bins=2.0),
        dict(esn0=10.0, next_bins=-3.0, next_level=1.25),
        dict(esn0=10.0, next_bins=0.0),
        dict(esn0=10.0, next_bins=-1.5, freq=0.1),
    ]
    for channel, role in enumerate(roles[:channels]):
        configs[channel].update(role)
    for config in configs:
        config['next_freq'] = config['freq'] + config['next_bins'] / 128
    return configs


def follow_case_configs(rng, channels):
    """Carrier follow cases that a whole-block clean test failed. A guard that straddles a half
    puts the guard and the next burst's own phase into one block, 1.5 to 3 FFT bins off. A next
    burst 10 or 16 dB stronger than the tracked carrier on or near its frequency runs on into its
    UW and data, whose chips must not step the frequency."""
    roles = [
        dict(esn0=None, follow_first=366, next_bins=-2.5),
        dict(esn0=None, follow_first=366, next_bins=2.5),
        dict(esn0=10.0, follow_first=363, next_bins=-3.0),
        dict(esn0=10.0, follow_first=366, next_bins=1.5),
        dict(esn0=None, next_level=10 ** 0.5, next_bins=0.0, next_preamble=256),
        dict(esn0=None, next_level=10 ** 0.5, next_bins=1.0, next_preamble=256),
        dict(esn0=10.0, next_level=10 ** 0.5, next_bins=-2.0, next_preamble=256),
        dict(esn0=10.0, next_level=10 ** 0.8, next_bins=0.0, next_preamble=256),
    ]
    configs = []
    for channel in range(channels):
        config = draw_config(
            rng,
            data_symbols=lambda: 0,
            freq=lambda: float(rng.uniform(-0.09, 0.09)),
            esn0=lambda: None,
            detect_symbols=lambda: int(rng.integers(8, 24)),
        )
        config.update(
            next_delay=float(rng.uniform(0, 4)),
            next_phase=float(rng.uniform()),
            next_level=1.0,
            next_preamble=None,
        )
        config.update(roles[channel % len(roles)])
        # The stronger bursts stay inside the 12-bit range
        if config['next_level'] > 1.0:
            config['amplitude'] = float(rng.uniform(128, 1024 / config['next_level']))
        config['next_freq'] = config['freq'] + config['next_bins'] / 128
        configs.append(config)
    return configs


def follow_early_configs(rng, channels):
    """Early follow start. The tracked carrier runs to tracked symbol 70 (100 for a burst that
    loads) and then carries 40 data symbols, so the last preamble block is data and the estimate
    is not loaded, and after the guard the next burst's preamble comes 1 to 3 FFT bins off. Frame
    sync shows a data block from symbol 112, 128 or 144, from which the loop follows and must
    reach the next carrier before symbol 305. A channel without the data block and one that
    loaded wait for symbol 305."""
    roles = [
        dict(esn0=None, next_bins=2.0, data_block=112),
        dict(esn0=None, next_bins=-3.0, data_block=128),
        dict(esn0=10.0, next_bins=-1.5, data_block=112),
        dict(esn0=10.0, next_bins=2.5, data_block=128),
        dict(esn0=None, next_bins=2.0, data_block=-1),
        dict(esn0=None, next_bins=-2.0, data_block=128, follow_first=100),
        dict(esn0=10.0, next_bins=1.0, data_block=112),
        dict(esn0=None, next_bins=-1.0, data_block=144),
    ]
    configs = []
    for channel in range(channels):
        config = draw_config(
            rng,
            data_symbols=lambda: 0,
            freq=lambda: float(rng.uniform(-0.09, 0.09)),
            esn0=lambda: None,
            detect_symbols=lambda: int(rng.integers(8, 24)),
        )
        config.update(
            next_delay=float(rng.uniform(0, 4)),
            next_phase=float(rng.uniform()),
            next_level=float(rng.uniform(0.95, 1.25)),
            next_preamble=None,
            follow_first=70,
            first_data=40,
        )
        config.update(roles[channel % len(roles)])
        config['next_freq'] = config['freq'] + config['next_bins'] / 128
        configs.append(config)
    return configs


def late_sweep_bursts():
    """Detection points from the preamble start to the last one whose UW is still found, noise-free
    and at 10 dB, at both edges of the range with the FFT residual of either sign."""
    bursts = []
    for esn0 in LATE_SWEEP_ESN0:
        for index, detect in enumerate(LATE_SWEEP_DETECT):
            for sign in (1, -1):
                residual = 0.0023 * sign * (1 if index % 2 == 0 else -1)
                bursts.append(dict(esn0=esn0, freq=0.125 * sign, residual=residual,
                                   detect_symbols=detect))
    return bursts


def late_sweep_configs(rng, roles):
    configs = []
    for role in roles:
        config = draw_config(
            rng,
            data_symbols=lambda: int(rng.integers(300, 400)),
            freq=lambda: 0.125,
            esn0=lambda: 10.0,
            detect_symbols=lambda: 0,
        )
        config.update(role)
        configs.append(config)
    return configs


def write_set(rng, configs, directory, prefix, header=False, follow=False):
    readings = []
    expected = []
    with open(os.path.join(directory, f'{prefix}channels.txt'), 'w') as index:
        index.write(f'{len(configs)}\n')
        for channel, config in enumerate(configs):
            if follow:
                # The block's tests sit up to 1 % off the receiver's, so a channel with a test
                # near its threshold gets new timing offsets and phase, at most ten times
                for _ in range(10):
                    y, a, b, t0, errors = make_follow_channel(rng, config)
                    points, margin, reach = follow_expected(y, config)
                    if margin >= FOLLOW_MARGIN:
                        break
                    config.update(delay=float(rng.uniform(0, 4)), next_delay=float(rng.uniform(0, 4)),
                                  next_phase=float(rng.uniform()))
                expected.append((points, reach))
            else:
                y, a, b, t0, errors = make_channel(rng, config)
            if header:
                readings.append(header_reading(y, config, t0))
            base_offset = int(rng.integers(0, 2 ** 48 - 2 ** 20))
            detect = LEAD * SPS + SPS * config['detect_symbols']
            freq_units = int(round(config['freq'] * 2 ** 24))
            coarse = int(round((config['freq'] + config['residual']) * 2 ** 24))
            phase_units = int(round(config['phase'] * 2 ** 24)) % 2 ** 24
            t0_units = int(round(t0 * 2 ** 16))
            esn0_quarter = -1 if config['esn0'] is None else int(round(config['esn0'] * 4))
            kick_units = int(round(config['kick'] / 360 * 2 ** 24))
            # Allowed decision errors: the ideal receiver's plus margin for loop noise
            max_errors = int(np.ceil(1.5 * errors + 8))
            # The UW of a follow channel lies past its samples, so the frame sync stand-in never finds it
            data_start = 2 * len(a) if follow else DATA_START
            fields = [len(y), base_offset, base_offset + detect, base_offset + detect + TRACK_START,
                      coarse, freq_units, phase_units, t0_units, config['uw_select'], len(a),
                      data_start, config['drop'], config['flush'], esn0_quarter, errors, max_errors,
                      kick_units, error_start(config), config['run_end'], config.get('data_block', -1)]
            index.write(' '.join(str(value) for value in fields) + '\n')
            with open(os.path.join(directory, f'{prefix}samples_{channel}.txt'), 'w') as handle:
                for value in y:
                    handle.write(f'{int(value.real)} {int(value.imag)}\n')
            with open(os.path.join(directory, f'{prefix}bits_{channel}.txt'), 'w') as handle:
                for bit_a, bit_b in zip(a, b):
                    handle.write(f'{bit_a} {bit_b}\n')
    if header:
        with open(os.path.join(directory, f'{prefix}esn0.txt'), 'w') as handle:
            for pooled, preamble in readings:
                handle.write(f'{pooled:.4f} {preamble:.4f}\n')
    if follow:
        # Per channel the number of points, the next carrier and the symbol count by which the loop
        # must be on it (-1 for none), then each point's symbol count and frequency, all in 2^-24
        # cycle per symbol, its seed angle (-1 for none) and the NCO phase, in 2^-24 cycle
        with open(os.path.join(directory, f'{prefix}expected.txt'), 'w') as handle:
            for config, (points, reach) in zip(configs, expected):
                handle.write(f"{len(points)} {int(round(config['next_freq'] * 2 ** 24))} {reach}\n")
                for count, freq, seed, phase in points:
                    handle.write(f'{count} {freq} {-1 if seed is None else seed} {phase}\n')


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--channels', type=int, default=8)
    parser.add_argument('--depth', type=int, default=4)
    parser.add_argument('--late-sweep-only', action='store_true',
                        help='write the late sweep vectors alone')
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    if not args.late_sweep_only:
        write_set(rng, channel_configs(rng, args.channels), args.out, '')
        write_set(rng, edge_configs(rng, args.channels), args.out, 'edge_')
        write_set(rng, late_configs(rng, args.channels), args.out, 'late_')
        for index in range(SWEEP_BURSTS // args.channels):
            configs = sweep_configs(rng, args.channels, index * args.channels)
            write_set(rng, configs, args.out, f'sweep{index}_')
        write_set(rng, constant_configs(rng, args.channels, args.depth, 0x00), args.out, 'zeros_')
        write_set(rng, constant_configs(rng, args.channels, args.depth, 0xFF), args.out, 'ones_')

        # The coarse set, the header sets and the late sweep draw from generators of their own, so
        # the other sets keep their vectors
        coarse_rng = np.random.default_rng(args.seed + 2)
        write_set(coarse_rng, coarse_configs(coarse_rng, args.channels), args.out, 'coarse_')
        header_rng = np.random.default_rng(args.seed + 3)
        for index in range(max(HEADER_BURSTS // args.channels, 1)):
            configs = header_configs(header_rng, args.channels, index * args.channels)
            write_set(header_rng, configs, args.out, f'header{index}_', header=True)
        follow_rng = np.random.default_rng(args.seed + 4)
        write_set(follow_rng, follow_configs(follow_rng, args.channels), args.out, 'follow_', follow=True)
        cases_rng = np.random.default_rng(args.seed + 5)
        write_set(cases_rng, follow_case_configs(cases_rng, args.channels), args.out, 'follow_cases_',
                  follow=True)
        early_rng = np.random.default_rng(args.seed + 6)
        write_set(early_rng, follow_early_configs(early_rng, args.channels), args.out, 'follow_early_',
                  follow=True)

    late_rng = np.random.default_rng(args.seed + 1)
    bursts = late_sweep_bursts()
    for index in range(0, len(bursts), args.channels):
        roles = bursts[index:index + args.channels]
        roles += roles[:args.channels - len(roles)]
        configs = late_sweep_configs(late_rng, roles)
        write_set(late_rng, configs, args.out, f'latesweep{index // args.channels}_')


if __name__ == '__main__':
    main()
