#!/usr/bin/env python3
"""Floating-point receiver of one channel, from energy detection to the RS decoder."""
import cmath
import math

import numpy as np
import reedsolo

import bdm_model as model

# Acquisition geometry in samples from the detection point D
FFT_START = 32
FFT_POINTS = 128
TRACK_START = 544

# Carrier gears in tracked symbols, gains as powers of two on the normalized error
PHASE_GEAR_END = 16
PULL_IN_END = 48
HOLD_SYMBOL = 96
LOAD_SYMBOL = 97
# Preamble estimate blocks: eight of 4 symbols from symbol 1, then four of 16 up to symbol 96
BLOCK_FIRST = 1
BLOCK_ENDS = (5, 9, 13, 17, 21, 25, 29, 33, 49, 65, 81, 97)
EARLY_SYMBOL = 33
# Weights of the phase steps into each block. The lag sum ends as 4 times the phases of the two
# last blocks minus those of the eight short ones, 64 symbols apart, and the early sum as the
# phases of the four last short blocks minus those of the four first, 16 symbols apart.
LAG_WEIGHTS = (0, 1, 2, 3, 4, 5, 6, 7, 8, 8, 8, 4)
EARLY_WEIGHTS = (0, 1, 2, 3, 4, 3, 2, 1)
# The loop takes the early frequency on symbol 49 when it is at least this far off, in cycles per
# symbol, and the first long block is clean
EARLY_LOAD_SYMBOL = 49
EARLY_LOAD_LIMIT = 2.0 / 128.0
ENTRY_SYMBOLS = 32
DATA_SCORE_FIRST = 16
DATA_SCORE_LIMIT = 15
DATA_SCORE_SWITCH = 8
CLEAN_BLOCK_FRACTION = 0.75
RECOVER_END = 96
RECOVER_END_UNLOADED = 192
GEARS = {
    "phase": (6, None),
    "pull_in": (5, 0),
    "settle": (4, -2),
    "entry": (6, None),
    "recover": (6, -2),
    "track": (3, -3),
    "recover_unloaded": (6, -1),
}
TIMING_GAINS = (5, -6)
# Amplitude over the first tracked symbols, a mean whose step follows the leading one of the count
AMPLITUDE_SYMBOLS = 64
AMPLITUDE_SHIFT_MAX = 6
CORDIC_GAIN = 1.646760258
ERROR_LIMIT = 2.0 ** 16

# Frame sync
LEVEL_SYMBOLS = 96
WINDOW_AMPLITUDE = 15.0
WINDOW_LIMIT = 31
UW_OFFSET_LIMIT = 63.0 / 64.0
FIRST_VISIT = 64
LAST_VISIT = 312
SEARCH_SAMPLES = 4 * (LAST_VISIT + 2) + 8

# Early UW miss on blocks of soft-decision sums. Measurements switch it off here.
EARLY_UW_MISS = True
SEARCH_BLOCK_SYMBOLS = 16
DATA_BLOCKS_TO_MISS = 6
DATA_BLOCKS_SEEN = 2
QUIET_BLOCKS_TO_MISS = 3
QUIET_BLOCKS_WITH_CARRIER = 2
# Past the last candidate a search holds while a carrier block ended this many symbols ago or less
HOLD_SYMBOLS = 112
SEARCH_SYMBOLS_MAX = 2 ** 15 - 1
# A search held past its last candidate follows the carrier from block to block. Blocks of 16
# symbols start at symbol 305 and are summed in halves of 8. A half is clean at 5/8 of its own
# magnitude sum and 1/16 of the nominal level, and each step between two clean blocks turns the
# frequency by half of the residual it shows and restarts the amplitude and the UW window level.
FOLLOW_START = 305
FOLLOW_BLOCK_SYMBOLS = 16
FOLLOW_HALF_SYMBOLS = 8
FOLLOW_FRACTION = 5.0 / 8.0
FOLLOW_FLOOR = 1.0 / 16.0
FOLLOW_GAIN = 0.5
# A search that has seen a data block and did not load the preamble estimate starts following at
# the first block from symbol 113, one block after the load
FOLLOW_START_EARLY = LOAD_SYMBOL + FOLLOW_BLOCK_SYMBOLS

# Lock detector windows and the level that drops lock
LOCK_LEVEL_SYMBOLS = 32
LOCK_SURPLUS_SYMBOLS = 128
LOCK_ACTIVITY_LIMIT = 31
LOCK_ACTIVITY_RISE = 2

# Es/N0 equalizer and moments
ESN0_DELAY = 4
ESN0_AVERAGE = 256
ESN0_LATE_START = 48
ESN0_TAP_SHIFT_MIN = 8
# Seeds and filter loss are looked up by the loop frequency in 1/128 cycle per symbol
ESN0_FREQ_STEPS = 128
ESN0_FREQ_INDEX_MAX = 31
# Seed rows (w0.5, w1.5, w2.5, w3.5, v1, v2) in 1/1024 of the amplitude: the other rail's chips
# 0.5 to 3.5 symbols away and the own rail's symbols 1 and 2 away
ESN0_SEED_UNIT = 1024.0
ESN0_SEEDS = (
    (2, -2, 1, 0, 0, 0), (6, -5, 3, -1, 0, 0), (10, -8, 4, -2, 1, 0), (14, -11, 6, -2, 1, -1),
    (17, -14, 8, -3, 2, -1), (21, -17, 10, -3, 3, -1), (25, -20, 11, -4, 4, -2), (29, -23, 13, -4, 5, -2),
    (33, -25, 14, -5, 6, -3), (37, -28, 16, -5, 7, -3), (41, -31, 17, -6, 9, -4), (45, -34, 19, -6, 11, -5),
    (48, -36, 20, -7, 12, -6), (52, -39, 21, -7, 14, -6), (56, -41, 22, -8, 16, -7), (60, -43, 22, -8, 18, -7),
    (63, -45, 23, -8, 20, -8), (67, -47, 24, -8, 22, -8), (71, -49, 24, -8, 24, -9), (74, -51, 24, -8, 26, -9),
    (78, -53, 24, -8, 28, -9), (82, -54, 24, -8, 30, -9), (85, -55, 23, -8, 32, -9), (89, -56, 23, -8, 33, -9),
    (92, -57, 22, -7, 35, -8), (96, -57, 21, -7, 37, -8), (99, -58, 20, -6, 39, -7), (102, -58, 19, -6, 40, -6),
    (106, -58, 18, -5, 42, -5), (109, -57, 17, -4, 43, -4), (112, -57, 16, -4, 44, -2), (116, -57, 14, -3, 45, -1),
)
# Matched filter loss that the taps cannot take back, in 1/64 of log2
ESN0_LOSS_UNIT = 64.0
ESN0_FILTER_LOSS = (0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 4,
                    4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 10, 10, 11, 12, 13, 14)
LOCK_ACTIVITY_GATE = 16
# A recover gear symbol whose context activity is below this takes the track gear, so that a
# constant stretch keeps its phase. Measurements switch it off with 0.
CONSTANT_ACTIVITY = 30
LOCK_LEVEL_FRACTION = 5.0 / 8.0
# Preamble moments. Tracked symbols 16 to 95 are summed four symbols late, until a rail of the
# point at tau or tau + 2 falls below -1/4 of the amplitude (from symbol 12 on) or data is seen.
# They are pooled with the data moments in the log domain, weighted by the two counts, once the
# equalized set has samples, and dropped when the UW is found after symbol 320. Measurements
# switch the pooling off here.
PREAMBLE_MOMENTS = True
PREAMBLE_FIRST = 16
PREAMBLE_END = 96
PREAMBLE_STOP_FIRST = 12
PREAMBLE_STOP_FRACTION = 0.25
PREAMBLE_UW_LIMIT = 320
PREAMBLE_MIN = 16
# Preamble weight in 1/32 by t = lg(preamble count) - lg(data count), lg being four times the
# leading one's position plus the next two bits, t limited to -16 to 15
PREAMBLE_WEIGHT_UNIT = 32
PREAMBLE_WEIGHTS = tuple(int(math.floor(32.0 / (1.0 + 2.0 ** (-t / 4.0)) + 0.5)) for t in range(-16, 16))

# Preamble reference for the UW rotation. An open reference that holds only the symbol that set
# it is set again from this symbol on by one that lies 45 degrees or more away.
REFERENCE_RESTART = 16
# A reference that holds only its first symbol takes the next one within 90 degrees, and near
# symbols are taken while the score is at most this. The narrow reference keeps 45 degrees and 0.
REFERENCE_WIDE_GATE = 0.25
REFERENCE_TAKE_SCORE = 4
REFERENCE_SHIFT_LIMIT = 3
REFERENCE_AGE_STEP = 8
REFERENCE_STALE = 9
# Measurements switch the reported rotation back to the UW correlation's own here
ROTATION_FROM_REFERENCE = True

SOFT_LIMIT = 7
MIN_THRESHOLD = 2
STATUS_NAMES = ["ok", "rs_fail", "hdr_fail", "truncated"]


def uw_bits(uw_select):
    pattern = model.UW_PATTERNS[uw_select]
    a = np.array([1 - 2 * ((pattern >> (127 - 2 * k)) & 1) for k in range(model.UW_SYMBOLS)], dtype=float)
    b = np.array([1 - 2 * ((pattern >> (126 - 2 * k)) & 1) for k in range(model.UW_SYMBOLS)], dtype=float)
    return a, b


def parabola(minus, centre, plus, limit=0.5):
    curvature = 2.0 * centre - minus - plus
    if curvature <= 0.0 or abs(plus - minus) > 2.0 * limit * curvature:
        return limit if plus > minus else -limit
    return (plus - minus) / (2.0 * curvature)


def _uw_bias_table():
    # A parabola through a raised cosine sampled at T/4 is biased. We map its estimate back to
    # the true offset by inverting the curve on a fine grid, out to a whole sample.
    true_offset = np.linspace(-1.0, 1.0, 2001)
    estimate = np.array([parabola(*model.raised_cosine((np.array([-1.0, 0.0, 1.0]) - x) / 4.0), limit=2.0)
                         for x in true_offset])
    return estimate, true_offset


UW_BIAS = _uw_bias_table()


def cubic_weights(mu):
    return (-mu * (mu - 1.0) * (mu - 2.0) / 6.0,
            (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
            -(mu + 1.0) * mu * (mu - 2.0) / 2.0,
            (mu + 1.0) * mu * (mu - 1.0) / 6.0)


def normalized(error, amplitude):
    """Loop error scaled by the leading one of the amplitude, as the block does."""
    if amplitude <= 0.0:
        return 0.0
    shift = math.floor(math.log2(CORDIC_GAIN * amplitude))
    value = 4096.0 * CORDIC_GAIN * error / 2.0 ** shift
    return max(-ERROR_LIMIT, min(ERROR_LIMIT, value))


def wrap(cycles):
    return cycles - math.floor(cycles + 0.5)


def soft_decision(value, amplitude):
    return max(-SOFT_LIMIT, min(SOFT_LIMIT, math.floor(8.0 * value / amplitude + 0.5)))


# Detection and acquisition

class EnergyDetector:

    def __init__(self, power, threshold, start):
        self.power = power
        self.threshold = max(threshold, MIN_THRESHOLD)
        self.restart(start)

    def restart(self, start):
        """Search from start with E_L at zero, as after a normal end of burst."""
        self.position = start
        self.long_average = 0.0
        self.pending = False

    def resume(self, cursor):
        """Search from the cursor with the state the last FFT window left, after a failed burst
        of unknown length. A pending detection is taken at the cursor."""
        self.position = cursor

    def group(self):
        value = float(self.power[self.position:self.position + 4].sum()) / 4.0
        self.position += 4
        self.long_average += (value - self.long_average) / 16.0
        return self.long_average >= self.threshold

    def run_through(self, end):
        """Groups of an FFT window up to end, leaving the last group's detection pending."""
        while self.position < end:
            self.pending = self.group()

    def next_detection(self, not_before, before=None):
        """Detection point D at or after not_before and, for a scheduled window, before its
        close. A pending detection is a link after a failed one and is taken whatever the window."""
        if self.pending:
            self.pending = False
            return self.position
        while self.position + 4 <= len(self.power):
            if before is not None and self.position + 4 >= before:
                return None
            if self.group() and self.position >= not_before:
                return self.position
        return None


def acquire(samples, detection, acq_bins):
    """Coarse frequency in cycles per symbol and the peak test."""
    start = detection + FFT_START
    sums = samples[start:start + 4 * FFT_POINTS].reshape(FFT_POINTS, 4).sum(axis=1)
    power = np.abs(np.fft.fft(sums)) ** 2
    bins = np.arange(-acq_bins, acq_bins + 1)
    peak = int(bins[int(np.argmax(power[bins % FFT_POINTS]))])
    centre = power[peak % FFT_POINTS]
    delta = parabola(power[(peak - 1) % FFT_POINTS], centre, power[(peak + 1) % FFT_POINTS])
    total = power.sum()
    return (peak + delta) / FFT_POINTS, total > 0.0 and 8.0 * centre >= total


# Symbol tracking

class Tracker:
    """Farrow interpolator, carrier NCO and loops of one burst. Each record holds the five
    derotated interpolants at tau - 1 to tau + 3."""

    def __init__(self, samples, detection, coarse):
        self.samples = samples
        self.detection = detection
        self.coarse = coarse
        self.base = detection + TRACK_START
        self.mu = 0.0
        self.phase = 0.0
        self.coarse_phase = 0.0
        self.freq = 0.0
        self.timing_integrator = 0.0
        self.count = 0
        self.after_uw = -1
        self.amplitude = 0.0
        self.block_sum = 0j
        self.block = None
        self.lag = 0.0
        self.early = 0.0
        self.early_freq = 0.0
        self.previous = (1.0, 1.0, 0.0)
        self.data_score = 0
        self.data_seen = False
        self.loaded = False
        self.follow_sum = 0j
        self.follow_reference = None
        self.follow_seed = None
        self.follow_magnitude = 0.0
        self.follow_halves = []
        self.follow_levels = []
        self.following = False
        self.data_block_seen = False
        self.early_taken = False
        self.level_restart = False
        self.preamble = PreambleMoments()
        self.recent = []

    def tau(self):
        return self.base + 2 + self.mu

    def fits(self):
        return self.base + 8 <= len(self.samples)

    def record(self):
        # The NCO and the estimate's phase are zero on symbol 0 and advance from symbol 1 on, as
        # in the block. The quadrant turn and so the whole pull-in depend on that start.
        step = self.coarse + self.freq
        if self.count > 0:
            self.phase += step
            self.coarse_phase += self.coarse
        weights = cubic_weights(self.mu)
        values = []
        for m in range(5):
            window = self.samples[self.base + m:self.base + m + 4]
            value = sum(w * s for w, s in zip(weights, window))
            angle = self.phase + (m - 1) * step / 4.0
            values.append(value * cmath.exp(-2j * math.pi * angle))
        return values

    def update(self, values, timing_active=True, activity=LOCK_ACTIVITY_LIMIT):
        i_tau, q_tau = values[1].real, values[1].imag
        i_half, q_half = values[3].real, values[3].imag
        k = self.count
        if self.after_uw < 0:
            self.preamble.add(k, values, self.recent, self.amplitude, self.data_seen)
            self.recent = [(i_tau, q_half)] + self.recent[:ESN0_DELAY - 1]

        # Carrier
        if self.after_uw < 0:
            error = q_tau - i_half
            runs = self.score_data(k, i_tau, q_half)
            correction = self.phase - self.coarse_phase
            if k == 0:
                self.quadrant(values[1])
            elif k < HOLD_SYMBOL and runs:
                self.carrier_step(error, "phase" if k < PHASE_GEAR_END else
                                  "pull_in" if k < PULL_IN_END else "settle")
            self.preamble_estimate(k, values[1], correction)
            self.follow_carrier(k, values[1])
        else:
            self.carrier_after_uw(values, activity)

        # Timing runs only after the UW, otherwise the step is exactly one symbol. After it the
        # loop holds on the lock surplus gate, and tau moves at the integrator alone.
        move = 0.0
        if self.after_uw >= 0:
            proportional = 0.0
            if timing_active:
                error = (math.copysign(1.0, i_tau) * (values[2].real - values[0].real)
                         + math.copysign(1.0, q_half) * (values[4].imag - values[2].imag))
                scaled = normalized(error, self.amplitude)
                self.timing_integrator += scaled * 2.0 ** (TIMING_GAINS[1] - 24)
                proportional = scaled * 2.0 ** (TIMING_GAINS[0] - 24)
            move = max(-0.5, min(0.5, proportional + self.timing_integrator))
            self.after_uw += 1

        # The loops above normalize by the amplitude of the symbols before this one, which is
        # the one in the block's context
        if k < AMPLITUDE_SYMBOLS:
            step = 2.0 ** min(int(k + 1).bit_length() - 1, AMPLITUDE_SHIFT_MAX)
            self.amplitude += (abs(i_tau) + abs(q_half) - self.amplitude) / step
        self.advance(4.0 + move)
        self.count += 1

    def score_data(self, k, i_tau, q_half):
        """Data score before the UW. Returns whether the symbol may update the loop,
        which needs both decisions on the preamble point, a score of 0 in the context and no data
        seen."""
        if k < DATA_SCORE_FIRST:
            return True
        score = self.data_score
        on_preamble = i_tau > 0.0 and q_half > 0.0
        runs = on_preamble and score == 0 and not self.data_seen
        if on_preamble:
            self.data_score = max(0, score - 1)
        else:
            self.data_score = min(DATA_SCORE_LIMIT, score + 2)
        if score >= DATA_SCORE_SWITCH:
            self.data_seen = True
        return runs

    def advance(self, distance):
        tau = self.tau() + distance
        self.base = math.floor(tau) - 2
        self.mu = tau - math.floor(tau)

    def quadrant(self, point):
        angle = cmath.phase(point) / (2.0 * math.pi)
        self.phase += (math.floor((angle - 0.125) * 4.0 + 0.5) % 4) / 4.0

    def carrier_step(self, error, gear):
        phase_gain, freq_gain = GEARS[gear]
        scaled = normalized(error, self.amplitude)
        if freq_gain is not None:
            self.freq += scaled * 2.0 ** (freq_gain - 24)
        self.phase += scaled * 2.0 ** (phase_gain - 24)

    def carrier_after_uw(self, values, activity):
        i_tau, q_tau = values[1].real, values[1].imag
        q_half = values[3].imag
        a = math.copysign(1.0, i_tau)
        b = math.copysign(1.0, q_half)
        previous_a, previous_b, previous_i_half = self.previous
        self.previous = (a, b, values[3].real)
        j = self.after_uw
        # On a constant stretch the transition detector sees only noise flips, whose terms push
        # the phase away from the point, and the plain detector holds it there
        constant = j >= ENTRY_SYMBOLS and activity < CONSTANT_ACTIVITY
        if j >= (RECOVER_END if self.loaded else RECOVER_END_UNLOADED) or constant:
            self.carrier_step(a * q_tau - b * values[3].real, "track")
            return

        # Transition detector, the I term one symbol late. The first symbol is skipped because
        # frame sync has just turned the NCO.
        error = 0.0
        if j > 0:
            error = ((previous_b != b) * a * q_tau
                     - (previous_a != a) * previous_b * previous_i_half)
        if j < ENTRY_SYMBOLS:
            gear = "entry"
        else:
            gear = "recover" if self.loaded else "recover_unloaded"
        self.carrier_step(error, gear)

    def follow_carrier(self, k, point):
        """Past the search's last candidate the loop holds, so the sums of the point at tau
        against the NCO follow a carrier that the search holds on, for example the preamble of a
        burst on another carrier behind a payload that was a carrier to its end. Each block is
        summed as two halves of 8 symbols. A half is clean when its sum reaches 5/8 of the sum of
        its points' magnitudes and 1/16 of the nominal level, so UW chips and noise fail at any
        level, and a block is clean when both halves are and the smaller reaches 5/8 of the
        larger. Two clean blocks in a row whose four halves all reach 5/8 of the largest give a
        step, so a guard between two carriers, which leaves a weak half, never enters one. The
        step is unwrapped around twice the turn between the block's own halves, and half of it is
        taken. The reference for the next step is the block's angle moved on by the change over
        half a block. A step also sets the amplitude from the four half levels, the value of
        |I(tau)| + |Q(tau + 2)| that a carrier of that level gives at 45 degrees, and the UW window
        level follows it from the next symbol, so a next burst weaker than the carrier before it
        gets its own levels.

        A link that tracked the end of a failed payload sees a data block and then the next
        preamble, which spoils the preamble estimate and leaves the loop at the payload's
        frequency, and the next UW can come before symbol 305. Such a search, with a data block
        seen and no estimate loaded, starts following at the first block from symbol 113. A normal
        burst without the estimate was detected late, so its blocks from there on hold UW chips
        and header symbols, which are not clean."""
        if not self.following:
            early = k >= FOLLOW_START_EARLY and self.data_block_seen and not self.loaded
            if (k - FOLLOW_START) % FOLLOW_BLOCK_SYMBOLS != 0 or not (k >= FOLLOW_START or early):
                return
            self.following = True
        elif (k - FOLLOW_START) % FOLLOW_HALF_SYMBOLS == 0:
            self.follow_halves.append(self.follow_half_end())
            if len(self.follow_halves) == 2:
                self.follow_block(*self.follow_halves)
                self.follow_halves = []
        self.follow_sum += point
        self.follow_magnitude += magnitude_estimate(point)

    def follow_half_end(self):
        """Angle and level of a half, and whether it is clean"""
        level = abs(self.follow_sum)
        clean = (level >= FOLLOW_FRACTION * self.follow_magnitude and
                 level >= FOLLOW_FLOOR * FOLLOW_HALF_SYMBOLS * self.amplitude / math.sqrt(2.0))
        half = (cmath.phase(self.follow_sum) / (2.0 * math.pi), level, clean)
        self.follow_sum = 0j
        self.follow_magnitude = 0.0
        return half

    def follow_block(self, first, second):
        levels = [first[1], second[1]]
        clean = first[2] and second[2] and min(levels) >= FOLLOW_FRACTION * max(levels)
        turn = wrap(second[0] - first[0])
        angle = first[0] + turn / 2.0
        four = levels + self.follow_levels
        if clean and self.follow_reference is not None and min(four) >= FOLLOW_FRACTION * max(four):
            step = 2.0 * turn + wrap(angle - self.follow_reference - 2.0 * turn)
            self.freq += FOLLOW_GAIN * step / FOLLOW_BLOCK_SYMBOLS
            angle += FOLLOW_GAIN * step / 2.0
            self.amplitude = math.sqrt(2.0) * sum(four) / (4 * FOLLOW_HALF_SYMBOLS)
            self.level_restart = True
            self.preamble.clear()
        self.follow_reference = angle if clean else None
        self.follow_levels = levels if clean else []
        self.follow_seed = first[0] + turn / 2.0 if clean else None

    def preamble_estimate(self, k, point, correction):
        """The estimate sums the point at tau against the coarse NCO, turned back by its own
        frequency, in blocks of 4 symbols from symbol 1 to 32 and of 16 symbols from 33 to 96.
        The short blocks unwrap a turn of up to 1/8 cycle per symbol and give the early frequency,
        which the estimate runs at from symbol 33, so the long blocks are summed near the carrier
        whatever the loop does. Each block's phase is its angle plus the mean phase of the
        estimate's own turn."""
        if k in BLOCK_ENDS:
            index = BLOCK_ENDS.index(k)
            first = BLOCK_ENDS[index - 1] if index > 0 else BLOCK_FIRST
            angle = cmath.phase(self.block_sum) / (2.0 * math.pi)
            mean = self.early_freq * ((first + k - 1) / 2.0 - EARLY_SYMBOL) if k > EARLY_SYMBOL else 0.0
            step = 0.0
            if index > 0:
                step = wrap(angle - self.block[0]) + mean - self.block[1]
            self.lag = LAG_WEIGHTS[index] * step + (self.lag if index > 0 else 0.0)
            if index < len(EARLY_WEIGHTS):
                self.early = EARLY_WEIGHTS[index] * step + (self.early if index > 0 else 0.0)
            self.block = (angle, mean, step, abs(self.block_sum) / (k - first))
            self.block_sum = 0j

        # Early frequency over the 16 symbols between the centres of the four first and the four
        # last short blocks
        if k == EARLY_SYMBOL:
            self.early_freq = self.early / 64.0

        # A carrier far off spins the point, which reads as data to the early UW miss
        if (k == EARLY_LOAD_SYMBOL and abs(self.early_freq) >= EARLY_LOAD_LIMIT
                and self.block[3] >= CLEAN_BLOCK_FRACTION * self.amplitude / math.sqrt(2.0)):
            self.freq = self.early_freq
            self.early_taken = True
        if BLOCK_FIRST <= k < LOAD_SYMBOL:
            turn = correction - (self.early_freq * (k - EARLY_SYMBOL) if k >= EARLY_SYMBOL else 0.0)
            self.block_sum += point * cmath.exp(2j * math.pi * turn)
        if k != LOAD_SYMBOL:
            return

        # A last block that runs into the UW sums chips at random angles and is not loaded
        angle, mean, step, level = self.block
        if level < CLEAN_BLOCK_FRACTION * self.amplitude / math.sqrt(2.0):
            return

        # Frequency over the 64 symbols between the centres of the short blocks and the two last
        # blocks, phase carried on 16.5 symbols from the centre of the last two
        estimate = self.lag / 512.0
        self.phase += angle - 0.125 + mean - step / 2.0 - correction + 16.5 * estimate
        self.freq = estimate
        self.loaded = True


# Frame sync

class UwSearch:
    """Four timing phases per visit on the 6-bit window, in-phase metrics for the choice and
    quadrature metrics for the fine timing and the residual angle."""

    def __init__(self, uw_select):
        self.a, self.b = uw_bits(uw_select)
        self.level = 0.0
        self.rail_i = []
        self.rail_q = []
        self.carry = 0.0
        self.taus = []

    def add(self, values, tau, count):
        if count < LEVEL_SYMBOLS:
            self.level += (abs(values[1].real) + abs(values[1].imag) - self.level) / 16.0
        step = self.level / 2.0 / WINDOW_AMPLITUDE

        def quantize(value):
            if step <= 0.0:
                return 0.0
            return float(max(-WINDOW_LIMIT, min(WINDOW_LIMIT, math.floor(value / step + 0.5))))

        # Position 4s + p holds the I value at tau + p - 2 and the Q value two samples later
        self.rail_i += [self.carry] + [quantize(values[m].real) for m in range(3)]
        self.rail_q += [quantize(values[m].imag) for m in range(1, 5)]
        self.carry = quantize(values[3].real)
        self.taus.append(tau)

    def metrics(self, symbols=model.UW_SYMBOLS):
        """M and Y per alignment (symbol, half), phase and visit, over the first symbols of the UW."""
        visits = len(self.taus)
        rail_i = np.array(self.rail_i + [self.carry])
        rail_q = np.array(self.rail_q)
        used = np.arange(model.UW_SYMBOLS) < symbols
        a, b = self.a * used, self.b * used
        last = model.UW_SYMBOLS - 1

        def strided(rail, shift):
            index = 4 * np.arange(visits) + shift
            inside = (index >= 0) & (index < len(rail))
            return np.where(inside, rail[np.clip(index, 0, len(rail) - 1)], 0.0)

        def window(rail, weights, shift):
            # Sum over k of weights[k] rail[4 (n - 63 + k) + shift] for every visit n
            total = np.zeros(visits)
            total[last:] = np.correlate(strided(rail, shift), weights, mode="valid")
            return total

        m = np.zeros((2, 4, visits))
        y = np.zeros((2, 4, visits))
        for p in range(4):
            m[0, p] = window(rail_i, a, p) + window(rail_q, b, p)
            y[0, p] = window(rail_q, a, p - 2) - window(rail_i, b, p + 2)
            m[1, p] = window(rail_q, a, p - 4) - window(rail_i, b, p)
            y[1, p] = -(window(rail_i, a, p - 2) + window(rail_q, b, p - 2))
        return m, y

    def find(self, allowed=lambda candidate: True, end=LAST_VISIT):
        """Confirmed candidate as (visit, alignment, phase, sign, d, theta, theta of the first
        half), or None."""
        m, y = self.metrics()
        m_half, y_half = self.metrics(model.UW_SYMBOLS // 2)
        visits = m.shape[2]
        strength = np.abs(m).reshape(8, visits)
        threshold = 64.0 * WINDOW_AMPLITUDE
        for visit in range(FIRST_VISIT, min(end, visits - 1)):
            if not allowed(visit):
                continue
            choice = int(np.argmax(strength[:, visit]))
            value = strength[choice, visit]
            if value < threshold or value <= strength[:, visit + 1].max():
                continue
            alignment, phase = divmod(choice, 4)
            sign = 1.0 if m[alignment, phase, visit] > 0 else -1.0

            def complex_metric(position):
                symbol, p = divmod(position, 4)
                return sign * complex(m[alignment, p, symbol], y[alignment, p, symbol])

            centre = complex_metric(4 * visit + phase)
            minus = complex_metric(4 * visit + phase - 1)
            plus = complex_metric(4 * visit + phase + 1)
            products = [(centre.conjugate() * other).real for other in (minus, centre, plus)]
            estimate = parabola(*products, limit=UW_OFFSET_LIMIT)
            offset = float(np.interp(estimate, *UW_BIAS))
            half = sign * complex(m_half[alignment, phase, visit], y_half[alignment, phase, visit])
            return (visit, alignment, phase, sign, offset, math.atan2(centre.imag, centre.real),
                    math.atan2(half.imag, half.real))
        return None


class PreambleReference:
    """Phase of the preamble carrier against the NCO after each symbol's loop update, kept beside
    the loop for the UW rotation of every burst. It reads the point one sample before tau, whose
    rails a late coarse timing has not yet moved onto the first UW chip. Tracked symbol 0 sets it
    from its own angle, and so does, from symbol 16 on, a symbol that is not near a reference that
    still holds only the symbol that set it. A symbol is near within 45 degrees, or within 90
    degrees of a reference that holds only its first symbol, so one noisy symbol 0 cannot shut out
    the preamble after it. A near symbol pulls the reference towards its angle while a score of
    misses, kept like the loop's data score from the second symbol taken, is 4 or less, with a
    weight that halves as symbols are taken, down to 1/8. The loop's own steps are taken off, the
    whole step while it is open and half of it once it is closed, because the UW angle walked back
    from the UW's middle to its start sees a step on the first chips with a weight below one. A
    score of 8 closes it, and a count of every eighth symbol after that marks it stale once the
    preamble it saw lies well before the UW. A narrow reference, with the 45-degree gate throughout
    and symbols taken only at a score of 0, serves a UW that starts on symbol 1, whose chips lie
    on the preamble's own quarter-cycle grid when near and pull the lone symbol 0 onto it."""

    def __init__(self, narrow=False):
        self.narrow = narrow
        self.phase = 0.0
        self.count = 0
        self.score = 0
        self.closed = False
        self.since = 0

    def add(self, point, k, step):
        angle = wrap(cmath.phase(point) / (2.0 * math.pi) - 0.125)
        opened = not self.closed
        difference = wrap(angle - self.phase)
        wide = self.count == 1 and not self.narrow
        near = abs(difference) < (REFERENCE_WIDE_GATE if wide else 0.125)
        alone = opened and self.count == 1 and not near
        if k == 0 or (k >= REFERENCE_RESTART and alone):
            self.phase = angle
            self.count = 1
            self.score = 0
            self.since = 0
        elif self.closed:
            if k % REFERENCE_AGE_STEP == 0:
                self.since = min(DATA_SCORE_LIMIT, self.since + 1)
        else:
            accepted = near and self.score <= (0 if self.narrow else REFERENCE_TAKE_SCORE)
            if accepted:
                self.count = min(self.count + 1, 2 ** REFERENCE_SHIFT_LIMIT)
                self.phase += difference / 2.0 ** int(math.floor(math.log2(self.count)))
            self.closed = self.score >= DATA_SCORE_SWITCH
            if self.count > 1 or accepted:
                self.score = max(0, self.score - 1) if near else min(DATA_SCORE_LIMIT, self.score + 2)
        self.phase = wrap(self.phase - (step if opened else step / 2.0))

    def reseed(self, angle):
        """Opens the reference again at a given angle, at full weight. A clean follow block gives
        its mean angle, so that a burst met past the last candidate gets its rotation against its
        own preamble and not against the carrier that the link first tracked. The load of the
        preamble estimate gives 45 degrees, so the reference opens at the phase the load has just
        set and then follows the NCO's drift on the estimate's frequency error up to the UW."""
        self.phase = wrap(angle - 0.125)
        self.count = 2 ** REFERENCE_SHIFT_LIMIT
        self.score = 0
        self.closed = False
        self.since = 0

    def usable(self):
        return not self.closed or self.since < REFERENCE_STALE


class DataBlocks:
    """Soft-decision sums of both rails while the UW is searched, for the early UW miss and the
    hold past the last candidate. A block is data when twice the magnitude of its sums falls
    below the sum of its magnitudes, which a carrier never does at any phase the loop holds it,
    and a carrier block when four times the magnitude of its sums reaches three times that sum."""

    def __init__(self):
        self.sums = [0, 0]
        self.magnitude = 0
        self.run = 0
        self.seen = 0
        self.quiet = 0
        self.carrier_since_data = False
        self.last_carrier = None
        self.blocks = []

    def since_carrier(self, k):
        return math.inf if self.last_carrier is None else k - self.last_carrier

    def add(self, values, k, amplitude):
        """Takes tracked symbol k, with the amplitude held before it, and tells whether the
        search ends on it."""
        soft = [search_soft(values[1].real, amplitude), search_soft(values[3].imag, amplitude)]
        self.sums = [total + value for total, value in zip(self.sums, soft)]
        self.magnitude += abs(soft[0]) + abs(soft[1])
        if k % SEARCH_BLOCK_SYMBOLS != SEARCH_BLOCK_SYMBOLS - 1:
            return False

        # Block end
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
            self.seen = min(self.seen + 1, DATA_BLOCKS_SEEN)
            self.quiet = 0
            self.carrier_since_data = False
            return self.run == DATA_BLOCKS_TO_MISS
        if carrier:
            self.run = 0
            self.carrier_since_data = True
        self.quiet = min(self.quiet + 1, QUIET_BLOCKS_TO_MISS)
        quiet_enough = self.quiet == QUIET_BLOCKS_TO_MISS or (self.quiet == QUIET_BLOCKS_WITH_CARRIER
                                                             and self.carrier_since_data)
        return self.seen == DATA_BLOCKS_SEEN and quiet_enough

    def restart(self):
        """The count of data blocks seen starts again when the loop takes the early frequency,
        unless a carrier block ended since the last data block. The preamble blocks before that
        symbol read as data when the coarse frequency is 5 bins or more off."""
        if not self.carrier_since_data:
            self.seen = 0


def magnitude_estimate(point):
    """Magnitude of a point as the larger rail plus half the smaller, 0 to 12 % high"""
    larger = max(abs(point.real), abs(point.imag))
    smaller = min(abs(point.real), abs(point.imag))
    return larger + smaller / 2.0


def search_soft(value, amplitude):
    """Soft decision of a search symbol. Symbol 0 meets no amplitude yet and saturates."""
    if amplitude <= 0.0:
        return 0 if value == 0.0 else int(math.copysign(SOFT_LIMIT, value))
    return soft_decision(value, amplitude)


class LockDetector:
    """Level and surplus averages from the first symbol after the UW, starting at the amplitude
    and at 1/8 of it. The surplus comes from decision transitions, so it moves only while a
    decision activity, counted over earlier symbols, stands at the gate or above."""

    def __init__(self, amplitude):
        self.amplitude = amplitude
        self.level = amplitude
        self.surplus = amplitude / 8.0
        self.activity = LOCK_ACTIVITY_LIMIT
        self.previous = None

    def update(self, values):
        level = abs(values[1].real) + abs(values[3].imag)
        surplus = level - abs(values[1].imag) - abs(values[3].real)
        self.level += (level - self.level) / LOCK_LEVEL_SYMBOLS

        # Activity from decision changes, taken after the gate has been read
        gate = self.activity >= LOCK_ACTIVITY_GATE
        decisions = (values[1].real < 0.0, values[3].imag < 0.0)
        changes = 0 if self.previous is None else sum(new != old for new, old in zip(decisions, self.previous))
        self.activity = max(0, min(LOCK_ACTIVITY_LIMIT, self.activity + LOCK_ACTIVITY_RISE * changes - 1))
        self.previous = decisions
        if gate:
            self.surplus += (surplus - self.surplus) / LOCK_SURPLUS_SYMBOLS
        return self.level >= LOCK_LEVEL_FRACTION * self.amplitude and self.surplus >= 0.0


class PreambleMoments:
    """Signed sums of I(tau) and Q(tau + 2) and their squares over the tracked preamble. A
    sample enters four symbols after it was taken, so the UW chips in flight are dropped when
    the stop test fires on a later chip."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.count = 0
        self.sum_i = 0.0
        self.sum_q = 0.0
        self.square = 0.0
        self.stopped = False

    def copy(self):
        other = PreambleMoments()
        other.__dict__.update(self.__dict__)
        return other

    def add(self, k, values, recent, amplitude, data_seen):
        rails = (values[1].real, values[1].imag, values[3].real, values[3].imag)
        if data_seen or (k >= PREAMBLE_STOP_FIRST and min(rails) < -PREAMBLE_STOP_FRACTION * amplitude):
            self.stopped = True
        if not self.stopped and PREAMBLE_FIRST + ESN0_DELAY <= k < PREAMBLE_END + ESN0_DELAY:
            i_value, q_value = recent[ESN0_DELAY - 1]
            self.count += 1
            self.sum_i += i_value
            self.sum_q += q_value
            self.square += i_value ** 2 + q_value ** 2

    def reading(self):
        """Es/N0 in dB, None below the count that pools or for a noise moment of zero or less"""
        if self.count < PREAMBLE_MIN:
            return None
        signal = self.sum_i ** 2 + self.sum_q ** 2
        noise = self.count * self.square - signal
        return 10.0 * math.log10(signal / noise) if noise > 0.0 else None


def log_count(n):
    """Four times log2 of a count, from the leading one and the two bits after it"""
    msb = n.bit_length() - 1
    return 4 * msb + (((n << 2) >> msb) & 3)


def preamble_weight(preamble_count, data_count):
    t = max(-16, min(15, log_count(preamble_count) - log_count(data_count)))
    return PREAMBLE_WEIGHTS[t + 16] / PREAMBLE_WEIGHT_UNIT


def esn0_freq_index(freq):
    """Row of the seed and loss tables for a loop frequency in cycles per symbol"""
    return min(int(math.floor(abs(freq) * ESN0_FREQ_STEPS)), ESN0_FREQ_INDEX_MAX)


class EsN0Estimator:
    """Decision-directed Es/N0 from two sets of moments. The plain set averages the decision
    samples as they come. The equalized set averages samples four symbols old, after an LMS
    equalizer has taken off the other rail's chips 0.5 to 3.5 symbols either side and the own
    rail's neighbours 1 and 2 symbols either side, and keeps the power of the ISI taken off, which
    counts as signal. The taps start from the offset's ISI weights at the loop frequency, scaled
    by the amplitude. The equalizer acts and learns only while the lock detector's decision
    activity stands at its gate. The moments average by the leading one of their count up to 256
    and restart 48 symbols after the UW for a burst without the preamble estimate. The reading
    gets the matched filter's loss at the loop frequency added back."""

    CROSS = (-4, -3, -2, -1, 0, 1, 2, 3)
    OWN = (-2, -1, 1, 2)

    def __init__(self, freq=0.0, amplitude=0.0, preamble=None):
        self.preamble = preamble
        self.samples = []
        self.signs = []
        self.taps = self.seeds(freq, amplitude)
        self.plain = [0.0, 0.0]
        self.equalized = [0.0, 0.0, 0.0]
        self.count = 0

    @classmethod
    def seeds(cls, freq, amplitude):
        """Taps for the loop frequency and the amplitude at the UW. The other rail's chips before
        the sample weigh +w and those after it -w for a positive frequency."""
        row = ESN0_SEEDS[esn0_freq_index(freq)]
        w05, w15, w25, w35, v1, v2 = (value * amplitude / ESN0_SEED_UNIT for value in row)
        sign = 1.0 if freq >= 0.0 else -1.0
        cross = [sign * w35, sign * w25, sign * w15, sign * w05, -sign * w05, -sign * w15, -sign * w25, -sign * w35]
        return cross + [v2, v1, v1, v2]

    @staticmethod
    def _shift(position):
        return min(position + 1, ESN0_AVERAGE).bit_length() - 1

    @staticmethod
    def _average(moments, values, step):
        for index, value in enumerate(values):
            moments[index] += (value - moments[index]) * step

    def update(self, values, loaded, active):
        """Adds one symbol, taken from the first symbol with the UW found."""
        sample = (values[1].real, values[3].imag)
        k = len(self.samples)
        position = k if loaded or k < ESN0_LATE_START else k - ESN0_LATE_START
        self._average(self.plain, (abs(sample[0]) + abs(sample[1]), sample[0] ** 2 + sample[1] ** 2),
                      2.0 ** -self._shift(position))
        self.samples.append(sample)
        self.signs.append([1.0 if value >= 0.0 else -1.0 for value in sample])
        self.count = k + 1
        j = k - ESN0_DELAY
        if j < 0:
            return

        # Signs of the I and Q decisions, equalized ones before sample j, raw ones from it on
        def a(n):
            return self.signs[n][0] if n >= 0 else 0.0

        def b(n):
            return self.signs[n][1] if n >= 0 else 0.0

        regressor_i = [b(j + c) for c in self.CROSS] + [a(j + c) for c in self.OWN]
        regressor_q = [-a(j + c + 1) for c in self.CROSS] + [b(j + c) for c in self.OWN]
        isi_i = sum(w * d for w, d in zip(self.taps, regressor_i)) if active else 0.0
        isi_q = sum(w * d for w, d in zip(self.taps, regressor_q)) if active else 0.0
        equalized_i = self.samples[j][0] - isi_i
        equalized_q = self.samples[j][1] - isi_q
        self.signs[j] = [1.0 if equalized_i >= 0.0 else -1.0, 1.0 if equalized_q >= 0.0 else -1.0]
        level = self.equalized[0] / 2.0
        position = j if loaded or j < ESN0_LATE_START else j - ESN0_LATE_START
        self._average(self.equalized, (abs(equalized_i) + abs(equalized_q), equalized_i ** 2 + equalized_q ** 2,
                                       isi_i ** 2 + isi_q ** 2), 2.0 ** -self._shift(position))
        if j > 0 and active:
            error_i = equalized_i - math.copysign(level, equalized_i)
            error_q = equalized_q - math.copysign(level, equalized_q)
            tap_step = 2.0 ** -max(self._shift(j) + 1, ESN0_TAP_SHIFT_MIN)
            self.taps = [w + tap_step * (error_i * d_i + error_q * d_q)
                         for w, d_i, d_q in zip(self.taps, regressor_i, regressor_q)]

    def value(self, freq=0.0):
        """Es/N0 in dB, the larger of the two sets' readings plus the filter loss at the loop
        frequency, 0 without moments and 40 for a noise moment of zero."""
        if self.count == 0:
            return 0.0
        readings = [self._reading(self.plain[0] ** 2, self.plain[1], self.plain[0])]
        if self.count > ESN0_DELAY:
            readings.append(self._reading(self.equalized[0] ** 2 + 2.0 * self.equalized[2],
                                          self.equalized[1], self.equalized[0]))
        ratios = [reading for reading in readings if reading is not None]
        if len(ratios) < len(readings) and (not ratios or max(ratios) <= 40.0):
            return 40.0
        data = max(ratios) + ESN0_FILTER_LOSS[esn0_freq_index(freq)] / ESN0_LOSS_UNIT * 10.0 * math.log10(2.0)
        preamble = None
        if PREAMBLE_MOMENTS and self.preamble is not None and self.count > ESN0_DELAY:
            preamble = self.preamble.reading()
        if preamble is None:
            return data
        weight = preamble_weight(self.preamble.count, min(self.count, ESN0_AVERAGE))
        return data + weight * (preamble - data)

    @staticmethod
    def _reading(signal, square, level):
        """A set's ratio in dB, None for a noise moment of zero or less, which reads 40 dB"""
        noise = 2.0 * square - level ** 2
        return 10.0 * math.log10(signal / noise) if noise > 0.0 else None


# Decoding

def header_fields(bits):
    word = int("".join(str(int(bit)) for bit in bits[:32]), 2)
    crc = int("".join(str(int(bit)) for bit in bits[32:40]), 2)
    return word, crc


def header_valid(word, crc, max_depth):
    rate = word >> 29
    rs_code = (word >> 28) & 1
    kprime = (word >> 20) & 0xFF
    depth = ((word >> 17) & 7) + 1
    limit = 239 if rs_code else 223
    return crc == model.crc8(word) and rate <= 4 and 1 <= kprime <= limit and depth <= max_depth


def payload_symbols(rate, input_bits):
    x_row, y_row = model.PUNCTURE[rate]
    period = len(x_row)
    kept_per_column = [int(x) + int(y) for x, y in zip(x_row, y_row)]
    coded = sum(kept_per_column) * (input_bits // period) + sum(kept_per_column[:input_bits % period])
    return coded, (coded + 1) // 2


def decode_payload(soft, rate, rs_code, kprime, depth):
    t = 8 if rs_code else 16
    length = kprime + 2 * t
    input_bits = 8 * depth * length + 6
    bits = model.viterbi(soft, rate, input_bits)
    stream = np.packbits(bits[:-6].astype(np.uint8)).tolist()
    codec = model.rs_codec(t)
    delivered = []
    corrected = []
    for c in range(depth):
        received = stream[c::depth]
        try:
            message, _, errata = codec.decode(bytearray(received))
            delivered += list(message)
            corrected.append(len(errata))
        except reedsolo.ReedSolomonError:
            delivered += received[:kprime]
            corrected.append(0xFF)
    return delivered, corrected


# Whole receiver

def receive(samples, threshold, acq_bins, uw_select, max_depth=8, window=None, group_start=0):
    """Demodulates the first burst of a stretch of one channel's samples. Returns None when no
    report would be made, otherwise a dict with the report fields the model predicts.

    window is a scheduled window as (open, close) in samples of the stretch, and group_start the
    first sample of a group of four, where the block's search began modulo 4."""
    # Silence after the stretch lets a burst near its end finish the UW search
    samples = np.concatenate([np.asarray(samples, dtype=complex), np.zeros(SEARCH_SAMPLES + 4 * (HOLD_SYMBOLS + 32))])
    power = samples.real ** 2 + samples.imag ** 2
    detector = EnergyDetector(power, threshold, group_start % 4)
    opening, close = (0, None) if window is None else window
    while True:
        detection = detector.next_detection(opening, close)
        if detection is None or detection + TRACK_START + SEARCH_SAMPLES > len(samples):
            return None
        detector.run_through(detection + TRACK_START)
        coarse, passed = acquire(samples, detection, acq_bins)
        if passed:
            return track(samples, detection, coarse, uw_select, max_depth)


def receive_all(samples, threshold, acq_bins, uw_select, max_depth=8, window=None, group_start=0, misses=None,
                ends=None):
    """Every report of a stretch of one channel's samples, in order, with search resumed after
    each burst as the block does. Arguments as for receive. A list given as misses collects
    every UW miss as (D, symbol at which the search ended, whether it ended early), and one given
    as ends the sample at which the search stopped, whose phase is that of the groups of four."""
    samples = np.concatenate([np.asarray(samples, dtype=complex), np.zeros(SEARCH_SAMPLES + 4 * (HOLD_SYMBOLS + 32))])
    power = samples.real ** 2 + samples.imag ** 2
    detector = EnergyDetector(power, threshold, group_start % 4)
    opening, close = (0, None) if window is None else window
    reports = []
    while True:
        detection = detector.next_detection(opening, close)
        if detection is None or detection + TRACK_START + SEARCH_SAMPLES > len(samples):
            if ends is not None:
                ends.append(detector.position if detection is None else detection)
            return reports
        detector.run_through(detection + TRACK_START)
        coarse, passed = acquire(samples, detection, acq_bins)
        if not passed:
            continue
        report, resume, known, miss = follow(samples, detection, coarse, uw_select, max_depth)
        if report is not None:
            reports.append(report)
        if miss is not None and misses is not None:
            misses.append((detection,) + miss)

        # A known end restarts E_L, any other failure leaves the FFT window's state to the next link
        if known:
            detector.restart(resume)
        else:
            detector.resume(resume)


def track(samples, detection, coarse, uw_select, max_depth):
    return follow(samples, detection, coarse, uw_select, max_depth)[0]


def follow(samples, detection, coarse, uw_select, max_depth):
    """The report of one burst, or None for a UW miss, the sample where search resumes, whether
    the burst's end is known there, and for a UW miss the symbol that ended the search and
    whether that was the early end."""
    tracker = Tracker(samples.tolist(), detection, coarse)
    search = UwSearch(uw_select)
    blocks = DataBlocks()
    reference = PreambleReference()
    narrow = PreambleReference(narrow=True)
    references = []
    states = []
    early_end = None
    end = None
    held = []
    visit = 0
    while tracker.fits():
        values = tracker.record()
        search.add(values, tracker.tau(), tracker.count)
        ending = blocks.add(values, visit, tracker.amplitude)
        tracker.data_block_seen = blocks.seen > 0
        if ending and EARLY_UW_MISS and early_end is None:
            early_end = visit
        derotation = tracker.phase
        tracker.update(values)
        if visit == EARLY_LOAD_SYMBOL and tracker.early_taken:
            blocks.restart()
        reference.add(values[0], visit, tracker.phase - derotation)
        narrow.add(values[0], visit, tracker.phase - derotation)
        if visit == LOAD_SYMBOL and tracker.loaded:
            reference.reseed(0.125)
        # A clean follow block is the preamble the held search may meet a UW after
        if tracker.follow_seed is not None:
            reference.reseed(tracker.follow_seed)
            tracker.follow_seed = None
        if tracker.level_restart:
            search.level = tracker.amplitude
            tracker.level_restart = False
        # A UW found at the first candidate starts on symbol 1 and has only symbol 0 before it
        chosen = narrow if visit == FIRST_VISIT else reference
        references.append((chosen.phase, chosen.usable()))
        states.append((tracker.base, tracker.mu, tracker.phase, tracker.coarse_phase, tracker.freq, tracker.loaded,
                       tracker.preamble.copy()))

        # Past the last candidate the search goes on while a carrier block ended recently
        held.append(blocks.since_carrier(visit) <= HOLD_SYMBOLS and visit < SEARCH_SYMBOLS_MAX)
        if visit >= LAST_VISIT and not held[-1]:
            end = visit
            break
        if early_end is not None and visit > early_end:
            break
        # A held search checks now and then whether its UW has been found, only to stop early here
        if visit > LAST_VISIT and visit % 64 == 0 and search.find(lambda c: c < LAST_VISIT or held[c], visit) is not None:
            end = visit
            break
        visit += 1
    if end is None:
        end = visit
    found = search.find(lambda candidate: candidate < LAST_VISIT or held[candidate], end)
    report = dict(detection=detection, coarse=coarse)

    # Visit n is tracked symbol n, fetched at D + 544 + 4n. A candidate at visit n is confirmed on
    # symbol n + 1, once that visit's metrics are in, so the last candidate (311) is confirmed on
    # symbol 312. A candidate confirmed on the symbol that ends the sixth data block in a row
    # still wins over the early miss, and a later one loses.
    if early_end is not None and (found is None or found[0] + 1 > early_end):
        return None, detection + TRACK_START + 4 * (early_end + 1), False, (early_end, True)
    if found is None:
        return None, detection + TRACK_START + 4 * (end + 1), False, (end, False)

    # Preset from the candidate, then continue from the state after the confirming visit
    visit, alignment, phase, sign, offset, theta, theta_half = found
    rotation = {(0, 1.0): 0, (1, 1.0): 1, (0, -1.0): 2, (1, -1.0): 3}[(alignment, sign)]
    uw_end = search.taus[visit] + phase - 2 - 2 * alignment + offset
    (tracker.base, tracker.mu, tracker.phase, tracker.coarse_phase, tracker.freq, tracker.loaded,
     tracker.preamble) = states[visit + 1]
    # A UW this late follows a preamble that began after the preamble moments' window
    if visit + 2 > PREAMBLE_UW_LIMIT:
        tracker.preamble.clear()
    # A UW past the last candidate follows a preamble that began after tracking, so the preamble
    # estimate came from another carrier and the UW path stands in for it
    if visit >= LAST_VISIT:
        tracker.loaded = False
    tracker.count = visit + 2
    move = uw_end + 4.0 - tracker.tau()
    tracker.phase += rotation / 4.0 + theta / (2.0 * math.pi) + (coarse + tracker.freq) * move / 4.0

    # Without the preamble estimate the two UW halves give the frequency. The whole UW's angle
    # holds at its middle, so the phase walks 2e over the 32 symbols between the half centres and
    # on to the header. The last 1/32 of that walk comes from the next NCO step at the new frequency.
    drift = wrap((theta - theta_half) / (2.0 * math.pi))
    if not tracker.loaded:
        tracker.phase += 2.0 * drift * 63.0 / 64.0
        tracker.freq += drift / 16.0
    reported = rotation
    if ROTATION_FROM_REFERENCE:
        # The UW's angle against the reference, walked back from its middle to its start
        phase_ref, usable = references[visit]
        turn = rotation / 4.0 + theta / (2.0 * math.pi) - phase_ref - 2.0 * drift
        if usable:
            reported = int(math.floor(4.0 * turn + 0.5)) % 4
    tracker.advance(move)
    tracker.after_uw = 0
    report.update(toa=16.0 * uw_end, rotation=reported, peak_rotation=rotation, theta=theta,
                  freq=coarse + tracker.freq, header=0, bytes=[], corrected=[])

    # Header
    lock = LockDetector(tracker.amplitude)
    esn0 = EsN0Estimator(tracker.coarse + tracker.freq, tracker.amplitude, tracker.preamble)
    soft = []
    for _ in range(model.HEADER_SYMBOLS):
        if not tracker.fits():
            return dict(report, status="truncated"), tracker.base, False, None
        values = tracker.record()
        active = lock.activity >= LOCK_ACTIVITY_GATE
        esn0.update(values, tracker.loaded, active)
        tracker.update(values, active, lock.activity)
        if not lock.update(values):
            return dict(report, status="truncated"), tracker.base, False, None
        soft += [soft_decision(values[1].real, tracker.amplitude), soft_decision(values[3].imag, tracker.amplitude)]
    bits = model.viterbi(np.array(soft, dtype=float), 0, 46)
    word, crc = header_fields(bits)
    report["header"] = word
    report["esn0"] = esn0.value(tracker.coarse + tracker.freq)
    if not header_valid(word, crc, max_depth):
        return dict(report, status="hdr_fail"), tracker.base, False, None

    # Payload
    rate = word >> 29
    rs_code = (word >> 28) & 1
    kprime = (word >> 20) & 0xFF
    depth = ((word >> 17) & 7) + 1
    t = 8 if rs_code else 16
    coded, symbols = payload_symbols(rate, 8 * depth * (kprime + 2 * t) + 6)
    # A payload abandoned part way has a known end L, projected at four samples per symbol from
    # the symbol at which it was abandoned. Search restarts at L + 1, as after a normal end at L.
    soft = []
    for index in range(symbols):
        tau = tracker.tau()
        last = math.floor(tau + 4.0 * (symbols - index - 1) + 2.5)
        if not tracker.fits():
            return dict(report, status="truncated"), max(last + 1, tracker.base), True, None
        values = tracker.record()
        report["esn0"] = esn0.value(tracker.coarse + tracker.freq)
        active = lock.activity >= LOCK_ACTIVITY_GATE
        esn0.update(values, tracker.loaded, active)
        tracker.update(values, active, lock.activity)
        if not lock.update(values):
            return dict(report, status="truncated"), max(last + 1, tracker.base), True, None
        soft += [soft_decision(values[1].real, tracker.amplitude), soft_decision(values[3].imag, tracker.amplitude)]
    delivered, corrected = decode_payload(np.array(soft[:coded], dtype=float), rate, rs_code, kprime, depth)
    status = "rs_fail" if 0xFF in corrected else "ok"
    return dict(report, status=status, bytes=delivered, corrected=corrected), last + 1, True, None
