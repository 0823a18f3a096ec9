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
RAM (one ``sw_ram_1r1w`` word of 214 bits per channel) that is read at stage 2 and written after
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

and compare E\ :sub:`64` >= 64 ``CH_THRESHOLD``. The register block hands over a threshold of at
least 2. A fresh step after an enable or a normal end of burst clears the group position, the group
sum and E\ :sub:`L`.

A group whose E\ :sub:`L` is above the threshold leaves a pending flag in the channel state, and
the detection itself is decided at the next sample, D, which is the detection point. It is taken
only if that sample is processed in search mode and D lies in the active window, or the channel is
chained (see below). We wait for sample D so that a window popped at the previous sample has
already been replaced by the next one. A window that closes at D and a next window that opens at D
therefore still catch a detection at D. The detector runs on in acquire mode, so the last group of
the acquisition (ending at D + 543) leaves its pending flag, and sample D + 544 is the first one
processed in search again after a failed peak test. That is how the links of a chain follow each
other 544 samples apart.

After a failed burst
--------------------

Frame sync tells us how a burst ended through the ``rearm_wait`` and ``rearm_known`` flags that
come with ``fresh`` from the ingest channel table. The fresh step handles the three cases.

.. list-table::
   :header-rows: 1

   * - ``rearm_wait``
     - ``rearm_known``
     - Burst ended by
     - Fresh step
   * - 0
     - x
     - Normal end, or enable from idle
     - Detector restarted, ``held`` clear
   * - 1
     - 1
     - Truncation after the header was checked
     - Detector restarted, ``held`` set
   * - 1
     - 0
     - ``hdr_fail``, UW miss, truncation before the header
     - No write, so the state stays as the FFT window left it

In the last case the state RAM still holds what the failed burst's own FFT window left in it,
because acquisition never steps a channel in track. E\ :sub:`L`, the group position (always 0 there,
since 544 is a multiple of four) and the pending flag of the group that ended at D + 543 all carry
over, and a pending detection is taken at the first sample searched. For example, a burst detected
at sample 1,000 that fails its header returns at its cursor, say sample 3,200. If the payload was
still strong at sample 1,543, the link is detected at 3,200 and fails its peak test on the payload
at 3,743, and the chain goes on from there.

With ``held`` set the channel waits for the sample ``rearm_at`` after the burst's last one, which
frame sync projects and the ingest keeps per channel. No group sets the pending flag meanwhile.
Every step compares its sample number with ``rearm_at``, the low 24 bits at stage 2 and the high
ones with the borrow at stage 3. The first sample step in search at or after ``rearm_at`` that finds
``held`` in the state it has just read restarts the detector at stage 4, before its own sample is
added, so the groups start at that sample exactly as after a normal end of burst. A channel whose
cursor is already past ``rearm_at``, after dropped samples, restarts with its first sample.

An overflow in search or acquire keeps E\ :sub:`L`, the pending flag and ``held``, and clears only
the group position and the group sum. The groups then start again at the next sample to arrive, and
a group cut short by the drop is forgotten. We read "the detector as the last group before the
drop left it" on the Interface page that way. With a drop right after a group that set the pending
flag, the detection is taken at the first sample after the drop if that sample is in the window.
With a drop in the middle of a group, the first group after the drop decides, so the earliest
detection is four samples after the drop. A hold-off to a known sample is unaffected, because the
burst's end has not moved.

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

Chained links
-------------

A link taken at the first sample searched after a failed link belongs to the failed link's window,
even if that window has closed in between (Interface, Detection after a failed burst). We keep one
flop per channel for this, ``chained``, beside the seen flag in ``sw_acq``. Every detection sets it,
and it survives a failed peak test, track and a fresh step after a burst of unknown length. The first
sample step in search writes it again with its own outcome, so it is set only while the next
sample searched follows a detection at once. Every other fresh step, a disable and a drop in
acquire clear it. A drop in search leaves it alone, because the first sample searched is then the
one after the drop. ``CANCEL`` clears it through ``cfg.window_cancel``, a pulse per channel from the
window registers, and wins over a step decided in the same cycle.

A chained detection does not touch the window sets. The failed link's window was popped when the
cursor passed its close, either at the failed peak test (the upkeep for D + 543) or at the first
sample after the return, and the step that takes the chained link does its upkeep on the active
window as usual. A next window whose close has already passed is popped and counted as discarded
by that same step, after the detection event. For example, with slot windows [300, 400) and
[500, 600) and a strong noise burst from sample 200, the link at 300 fails at 843 and pops the first
window. The link at 844 is chained, and its step discards the second window.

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
disable (mode idle), an overflow (search with flush, groups restarted), a pass (track, with the
result record) or a failure (``EventPeakFail`` and search, detector state kept).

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
passes when 8 P\ :sub:`0` is at least the sum of all 128 powers, using the full 32-bit P, and that
sum is not zero. A frame of exact silence would otherwise pass with 0 >= 0. The sum is taken over
the rounded powers, so a frame whose bins all round to zero also fails.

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
is 0.01 bin plus the effect of rounding the components), back-to-back frames, an all-zero frame that
must fail, and a reset with frames in flight. Then it drives the whole unit with a behavioural ingest
and register model through 15 channel scenarios, eight channels at a time:

.. list-table::
   :header-rows: 1

   * - Scenario
     - Case
   * - 0, 1
     - Hold-off to a known sample inside a burst, with the next burst 32 samples later, and one that
       has already passed
   * - 2
     - A burst caught by the next window
   * - 3
     - An empty window discarded at once, then an open free-running window replaced by ``ARM`` with
       ``CANCEL`` with one that has already closed
   * - 4
     - A noise burst that fails the peak test link after link, then a tone burst
   * - 5
     - Return after a burst of unknown length into silence, with the pending detection taken at the
       first sample searched
   * - 6, 7
     - Disable while acquiring, overflow while searching noise
   * - 8
     - A slot window that closes during a failed link, a queued window discarded by the chained
       link, and the chain running on to the next burst
   * - 9
     - The same with ``CANCEL`` during the first link, so the chain stops
   * - 10
     - Return after a burst of unknown length whose slot has closed, and the chain to the next burst
   * - 11, 12
     - A drop in search just after a pending group, and a drop in acquire halfway through a group
   * - 13
     - A drop during a hold-off to a known sample
   * - 14
     - A noise-free channel at threshold 2, where two links fail on frames with no power

The expected updates, events and pops come from a sample-exact Python model of the rules above,
written from the Interface page. The bound checkers ``sw_acq_chk``, ``sw_acq_step_chk``,
``sw_acq_spectrum_chk`` and ``sw_acq_peak_chk`` cover queue overflow, the pull handshake, one step
and one update per channel, updates only from search and acquire, a state kept through a failed
peak test and a return after a burst of unknown length, a restart on every other return, a drop
that keeps E\ :sub:`L` and the pending flag, a pending detection taken at the next sample searched
in the window or after a failed link and nowhere else, ``CANCEL`` ending a chain, the hold-off to a
known sample ending exactly at ``rearm_at``, a new window starting unseen, and post-processing
finishing before the next frame.

A reset of the whole unit in mid-scenario and back-pressure on the pull port longer than a few
cycles are not covered by this test.
