Acquisition
===========

The acquisition unit (``sw_acq``) owns every channel in search and acquire mode. It pulls the
channel's samples one at a time from the cursor, runs the energy detector on them, and after a
detection sums the preamble four samples at a time into the channel's slot of the FFT input
buffer. One streaming FFT and peak search (``sw_acq_spectrum``) serve all channels and return the
coarse frequency and the peak test, which move the channel to track or back to search.

We step all channels through one pipeline and allow at most one step per channel in flight. A
step is a pulled sample, a result from the spectrum engine, or a control step for a channel with
``fresh``, ``overflow`` or ``disable_request`` set, which needs no sample. Because a channel never
has two steps in flight, its detector, decimator and detection snapshot can live in a small state
RAM (one ``sw_ram_1r1w`` word of 296 bits per channel) that is read at stage 2 and written after
stage 7 without any bypass. A channel stays busy for two cycles after its decision so that the
ingest table shows the new mode and flags before the channel is picked again. Reset clears the
scheduler, the pipeline, the queues and the spectrum engine. The state RAM is not reset, because a
channel's first step after an enable is a fresh step that writes it.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``sw_acq``
     - Round-robin scheduler, pull port, channel flags, event queues, FFT request queue and input
       buffer
   * - ``sw_acq_step``
     - Step pipeline, state RAM, decisions
   * - ``sw_acq_spectrum``
     - Frame slots, input buffer reads, FFT and peak search
   * - ``sw_acq_fft``, ``sw_acq_fft_stage``
     - 128-point radix-2 single-path delay-feedback FFT
   * - ``sw_acq_peak``
     - Bin powers, peak and total, parabolic interpolation, peak test
   * - ``sw_multiplier`` (common)
     - Signed multiply over two registered stages
   * - ``sw_acq_pkg``
     - Widths, the state record and the twiddle table

Energy detector
---------------

Groups of four samples are counted from the sample where search began. For a group with power sum
G (the sum of I\ :sup:`2` + Q\ :sup:`2`, so e = G/4) we keep the long average in units of 1/64
LSB\ :sup:`2` and update it exactly as

   E\ :sub:`64` := E\ :sub:`64` + floor((16 G - E\ :sub:`64`) / 16)

and compare E\ :sub:`64` >= 64 ``CH_THRESHOLD``. The short sum is the sum of the last four group
sums (16 S), and only the hold-off uses it, compared as sum < 16 floor(``CH_THRESHOLD`` / 2). The
register block hands over a threshold of at least 2, so half of it is never 0. Both the group
count and the averages restart from zero on a fresh step or an overflow.

A group whose E\ :sub:`L` is above the threshold leaves a pending flag in the channel state, and
the detection itself is decided at the next sample, D, which is the detection point. It is taken
only if that sample is processed in search mode and D lies in the active window. We wait for
sample D so that a window popped at the previous sample has already been replaced by the next one.
A window that closes at D and a next window that opens at D therefore still catch a detection at
D. The same rule gives the immediate re-detection after a failed peak test, because the last group
of the acquisition (ending at D + 543) leaves its pending flag and sample D + 544 is the first one
processed in search again.

Hold-off
--------

A fresh step with ``rearm_wait`` writes the state with ``armed`` clear, so no group sets the
pending flag, and with ``rearm_known`` copied from the channel table. The two flags give the two
hold-offs of the Interface page.

Without ``rearm_known`` the energy rule applies. No group arms detection until at least four
groups have been seen since search began and the short sum is below half the threshold.
E\ :sub:`L` is then set to zero.

With ``rearm_known`` the channel waits for the sample ``rearm_at`` after the burst's last one,
which frame sync projects and the ingest keeps per channel. Every step compares its sample number
with ``rearm_at``, the low 24 bits at stage 2 and the high ones with the borrow at stage 3. The
first sample step in search at or after ``rearm_at`` that finds ``armed`` clear and
``rearm_known`` set in the state it has just read restarts the detector at stage 4, before its
own sample is added, so the groups start at that sample exactly as after a normal end of burst. A
channel whose cursor is already past ``rearm_at``, after dropped samples, restarts with its first
sample.

An overflow restarts the detector with detection held off. It keeps ``rearm_known`` if the
channel was still waiting for ``rearm_at``, because the burst's end has not moved, and otherwise
starts the energy rule.

We end the hold-off at half the threshold because S is not steady over an offset-QPSK payload.
Where both rails alternate their symbols, the raised-cosine pulses turn into a sine on one rail and
a cosine on the other, so the envelope is flat at the symbol amplitude and the signal power is half
that of the preamble. With the threshold midway between the noise power and the preamble power, as
in the top-level tests, such a stretch sits right at the threshold. When the hold-off ended at the
threshold itself, ``make top-drop_holdoff BUILD=small SEED=11`` showed S of the abandoned burst's
payload falling to 297,315 LSB\ :sup:`2` at sample 5038 against a ``CH_THRESHOLD`` of 311,749. The
channel then detected inside the burst and ran FFTs that failed the peak test. Half the threshold
(155,874) lies well below that payload floor and about three times above the noise power at the
test's Es/N0 of 10 dB. With the rule at half the threshold the same run detects nothing between the
first drop (sample 4970) and the next burst, which is detected at sample 6744.

The energy rule still fails at the edge of the acquisition range and at 4 dB (Interface,
Detection). At 0.125 of the symbol rate the alternating stretch sits at 0.625 of the symbol rate
after the offset, where the matched filter passes about a tenth of its power, so the payload's S
can fall below half the threshold. An energy rule cannot tell that stretch from the guard. That is
why a burst truncated after its header is held off to its known last sample instead. After
``hdr_fail`` and a UW miss the length is unknown. Following such a burst in track mode until its
own symbol level falls was weighed and not built, because below about 8 dB the noise alone keeps
that level up through an 8-symbol guard, and the next burst's preamble then keeps it up for good,
so the next burst would be lost where the energy rule only detects it late.

Windows
-------

On each search step for sample n the active window is popped when its close is at or before
n + 1, the cursor after the step. The pop is flagged as discarded if the window was never seen with
its close beyond the cursor, that is if close <= n and no earlier step saw it open. A failed peak
test does the same upkeep as a step for sample D + 543. A window that is cancelled while a step is
in flight is left alone by that step. Only one window is popped per step, and the regs apply the
pop before the channel's next step. A step asks for its channel's active window as it enters the
pipeline (``cfg.window_read_channel``) and takes the counts from the control unit's window RAM one
cycle later (``cfg.window_view``).

The seen flag lives in a flop per channel. It is cleared by every pop, when the active set
empties and when a command puts a window into the active set (``cfg.window_new``). The pop covers
a next window that moves up, and ``cfg.window_new`` covers ``ARM`` with ``CANCEL``
where the set never reads empty. Without the second case the replaced window's flag would carry
over, and a new window whose close had already passed would be retired without being counted. A
step in flight when the command lands skips its upkeep, and its retirement would carry a stale tag
anyway. A step that enters the pipeline in the cycle of the command already reads the new window,
so it does its upkeep as usual.

Acquisition
-----------

Sample D is the first acquire sample. Samples D to D + 31 only feed the energy detector. From
D + 32 every group of four is summed into 14-bit I and Q, giving the FFT input for bin slot m = 0
to 127. The buffer holds two slots per 56-bit word, at address ``{channel, m/2}`` with the even slot
in the lower half. The sum for an even slot waits in the channel state (``even_bin``) and is written
together with the next odd one, so the buffer needs no write mask. The spectrum engine still reads
one slot per cycle. It reads a word on the even slot and keeps the odd half for the next cycle.
After sample D + 543 the channel is queued for the FFT and takes
no more steps until its result is back. The result step then applies, in this order, a pending
disable (mode idle), an overflow (search with flush and hold-off), a pass (track, with the result
record) or a failure (``EventPeakFail`` and search, detector state kept).

FFT
---

Frames start on 128-cycle slot boundaries, one channel per frame, taken from the request queue in
order. Each of the seven stages holds the first half of every block in a delay line of 64, 32 down
to 1 entries and meets it with the second half in a butterfly. The differences are turned by
twiddles round(16384 cos) and round(16384 sin) through four two-stage multipliers, and the product
bits below the last two are dropped before the final rounding add. In the sixth stage the twiddles
are 1 and -j, which that rounding leaves exact, so the stage swaps and negates instead and keeps
the same three-cycle latency.

The lines of 64 and 32 entries are ``sw_ram_1r1w`` instances with a rolling address, set to map to
a register-file macro although they are below the usual size for one. Every cycle the line writes
at the pointer and reads at the pointer plus one, and the word read shows on the next cycle, so the
delay is exactly that of a shift register. The valid flags of these lines stay in flops because
they are reset. The shorter lines stay as shift registers. Widths grow by one bit per stage
from 15 to 22 bits, which holds the largest input without overflow. Bins leave in bit-reversed
order, and bin k (taken as k - 128 for k >= 64) is k/128 cycles per symbol.

The frame rate is one per 128 cycles. A result is ready about 300 cycles after its frame starts.

Peak search
-----------

We search on power. Each bin's components are rounded to 16 bits (divided by 64), squared and
summed to a 32-bit power P. The strongest bin with \|k\| <= ``ACQ_RANGE`` is the peak, and on equal
powers the lowest signed bin wins. Its neighbours are read back from a bank that holds the whole
frame, so a neighbour outside the range is read as well. Two banks alternate between frames. Each
bank (128 x 30 bits) is set to map to a register-file macro, because in flops its write decode and
read mux would cost several times the area of the macro.

With P\ :sub:`-`, P\ :sub:`0` and P\ :sub:`+` taken as P/4, the offset is

   delta = (P\ :sub:`+` - P\ :sub:`-`) / (2 (2 P\ :sub:`0` - P\ :sub:`-` - P\ :sub:`+`))

The magnitude of the ratio is formed by ``sw_divider`` after both terms are shifted right
together until the denominator fits in 24 bits. The quotient has 12 bits, so delta has a resolution
of 1/4096 bin. If the curvature is not positive, or the ratio would exceed one half, a neighbour
outside the range is stronger than the peak and delta is set to plus or minus one half towards it.
The coarse frequency is (k + delta) 2\ :sup:`17` in units of 2\ :sup:`-24` cycles per symbol.

Parabolic interpolation of power over a rectangular window is biased. For a clean tone the error
reaches 0.28 bin, about 0.22 % of the symbol rate, which the carrier loop removes. The peak test
passes when 8 P\ :sub:`0` is at least the sum of all 128 powers, using the full 32-bit P.

Measured results
----------------

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - FFT frames
     - One per 128 cycles, results at most 144 cycles apart
   * - Bin error against a floating-point FFT
     - At most 15 LSB of 22 bits over seeds 1 to 6 and 11 (the test allows 32)
   * - Channel step
     - 9 cycles from the returned sample to the update. A channel took 6,000 steps in about
       80,000 cycles with a pull latency of 3 and a quarter of the pulls refused
   * - Whole-unit scenarios
     - Detection points, updates, events and window pops identical to the model
   * - Synthesis of the unit alone, large build (``make synth BUILD=large SYN_TOP=sw_acq``)
     - 88,170 cells, 17,887 um\ :sup:`2` and 27 macros, 272 ps of setup slack at the slow corner
       before placement

Verification
------------

``make unit-acq`` runs ``tb_acq``. It checks the 128 bins of every frame against numpy within 32
LSB, the peak test and the coarse frequency against a numpy model of the peak search (the tolerance
is 0.01 bin plus the effect of rounding the components), back-to-back frames, and a reset with
frames in flight. Then it drives the whole unit with a behavioural ingest and register model through
eight channel scenarios: a free-running and a scheduled window, a burst caught by the next window,
an empty window discarded at once and then an open window replaced by ``ARM`` with ``CANCEL`` with
one that has already closed, a noise burst that fails the peak test repeatedly, a hold-off inside a
burst whose tail carries half the preamble power at a threshold midway between noise and preamble,
the same burst held off to its last sample with the next burst 32 samples later, a hold-off to a
sample that has already passed, a disable while acquiring and an overflow while searching. The expected updates,
events and pops come from a sample-exact Python model of the rules above. The bound checkers
``sw_acq_chk``, ``sw_acq_step_chk``, ``sw_acq_spectrum_chk`` and ``sw_acq_peak_chk`` cover queue
overflow, the pull handshake, one step and one update per channel, updates only from search and
acquire, both hold-offs ending exactly where their rules say with E\ :sub:`L` cleared, no detection
while held off, a new window starting unseen, and post-processing finishing before the next frame.

A reset of the whole unit in mid-scenario and back-pressure on the pull port longer than a few
cycles are not covered by this test.
