Verification
============

The top-level testbench drives ``sw_bdm_top`` through its pins only. It is a set of plain
SystemVerilog classes in ``dv/tb``: a burst transaction, a transmitter, a channelizer model, a
sample driver, an AXI4-Lite bus functional model, a report monitor, a reference model and a
scoreboard. Everything it expects comes from the specification (the Burst format and Interface
pages), never from the RTL. A NumPy model in ``dv/model`` checks the testbench's own transmitter
and channelizer and gives the floating-point reference for the accuracy and error-rate targets.

The firmware calls (``sw_chan_cfg``, ``sw_threshold``, ``sw_window``, ``sw_window_cancel``,
``sw_irq_enable``, ``sw_irq_clear``, ``sw_pps_latch`` and the 48-bit reads) are the C functions of
``sw/src/sw_bdm_fw.c``, written against the register header and called through DPI-C. A call fills
a batch with the register accesses it needs, the bus functional model performs them and hands the
read data back, and C assembles the 48-bit values. The testbench also takes every register offset,
reset value and field mask from the firmware layer's register table, which is built from the
header's macros, so every top-level test exercises the header. We split the work this way because Verilator 5.052 cannot run a DPI-exported task that
waits on the clock.

``make test BUILD=small SEED=11`` runs the unit tests, the demodulator's late sweep in both builds
(``make late-sweep``), the testbench model check, every test named in ``dv/tests/top_tests.txt``
or ``dv/tests/known_issues.txt`` and finally the RS cross-check. The late sweep of the build under test reuses the unit test's
binary and vectors, and the other build gets its own binary with the late sweep vectors alone.
``BUILD=large`` runs the same tests on the large build. The unit benches and the late sweep build
and run one after another beside the top-level build and tests, which run ``JOBS`` at a time. The
tests of ``dv/tests/first_tests.txt`` start first, longest first, so that a long test does not start
last and run alone at the end. The order comes from the CPU time that the last lines of each test's
``sim.log`` report, from about 200 s for ``holdoff_payload`` down to about 50 s, and a new test that
takes longer than about a minute should be added there. A test passes only when its log has a line
starting with ``PASS``. Any error, a
check that could not run, or the watchdog gives a line starting with ``FAIL`` and the reason.
The tests of ``dv/tests/known_issues.txt`` run as well and print their verdict, but they do not
decide ``make test``, even when ``top_tests.txt`` names them too.

Stimulus
--------

Each burst is randomized once. The fields and their ranges follow the Burst format page, except
that the amplitude is drawn without regard to the Es/N0, so a low-Es/N0 burst can drive samples
past 12 bits and be clipped.

.. list-table::
   :header-rows: 1

   * - Field
     - Range
   * - Channel
     - 0 to ``NumChannels`` - 1
   * - Symbol rate
     - 64,000 to 512,000 symbols per second
   * - Inner rate, RS code, k', I
     - any valid header, I up to ``MaxDepth``
   * - Spare bits, payload bytes
     - uniform
   * - Frequency offset
     - within ``ACQ_RANGE`` (1 to 32 bins of Rs/128), in steps of 1e-6 of the symbol rate
   * - Carrier phase
     - any, in millidegrees
   * - Timing offset
     - a whole symbol, in steps of 1/1024 sample
   * - Es/N0
     - 4 to 30 dB in 0.25 dB steps, or noise-free
   * - Amplitude
     - 128 to 1024 LSB per rail at the symbol instants
   * - UW select, lead and guard
     - any UW, 16 to 64 symbols before the preamble, 8 to 32 symbols after the burst

The channelizer model produces the matched-filter output directly. Both rails are sums of raised
cosine pulses (roll-off 0.35, cut at 12 symbols), I centred at *kT* and Q at *kT* + *T*/2, sampled
4 times per symbol. The carrier offset and phase rotate the signal after the pulse shaping. Noise is
white Gaussian noise passed through a unit-energy root-raised-cosine filter, so its variance per
rail is A\ :sup:`2` / (Es/N0) and its correlation is the raised cosine. Samples are rounded and
saturated to 12 bits, and the unused lane bits carry random values. The model also gives the true
TOA (16 times the I-rail instant of UW symbol 63, in samples) and the burst's last sample.

A burst can instead be sent with its carrier ahead of the matched filter (``carrier_before_filter``
in ``tb_burst``), as on air. The transmitter then shapes both rails with root-raised-cosine pulses,
the carrier offset and phase rotate them, white Gaussian noise of variance A\ :sup:`2` / (Es/N0) per
rail is added to every sample, and the receive root-raised-cosine filter gives the samples. Both
filters have unit energy on the 4-sample grid and are cut at 12 symbols, so Es/N0 is that of the
burst ahead of the filter, and at zero offset the samples equal those of the default model within
0.4 % of the amplitude. Away from zero the receive filter cuts into the burst's band and leaks each
rail into the other. Random data loses about 0.25 dB of power in the filter at 0.125 of the symbol
rate and 0.85 dB at 0.25.

Note that only ``esn0_offset``, ``esn0_hdr_offset`` and ``toa_offset`` use this channel at the top
level, and the Es/N0 sweep of the demodulator's unit bench has the same one. Every other test keeps the default model,
which differs from the channel of the Burst format page because an offset there adds no ISI and costs no signal.
The Es/N0, TOA and frequency checks of the other top-level tests at large offsets are therefore
taken without that ISI (Demodulator page, Amplitude, lock and Es/N0).

Every channel's samples are one stream of bursts with their lead and guard, and the noise level
of each stretch is that of its burst. The detection threshold written to ``CH_THRESHOLD`` lies
halfway between the largest noise power and the smallest preamble power of the channel's bursts.

The CI tests feed samples faster than real time. A channel gets one sample every 24 to 48 cycles
(about 3 to 6 Msym/s per channel against 512 ksym/s on air) unless the test says otherwise. The
single-channel tests keep k' at 120 or below to keep the run short.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Report fields
     - channel, status, inner rate, RS code, I, k', spare bits and byte count exactly as the
       reference model predicts, unlisted bits zero
   * - Codeword outcomes
     - exact corrected counts on noise-free bursts (injected byte errors included), at most t or
       0xFF on noisy bursts, 0 for *c* >= I and for reports without bytes
   * - Payload
     - every byte exactly
   * - TOA
     - within 16/64 symbol of the true instant
   * - TOA spread
     - RMS error at most 1.5 times the square root of the modified Cramer-Rao bound, over the
       bursts of one Es/N0 (tests ``toa_rms`` and ``toa_offset``)
   * - Frequency
     - within 0.5 % of the symbol rate
   * - Es/N0
     - within 1.5 dB up to 20 dB, at least 18 dB above 20 dB and for noise-free bursts
   * - Report latency
     - first report beat within 23,000 cycles of the cycle the burst's last sample was accepted,
       on every burst of a test that holds ``m_axis_tready_i`` high
   * - Count and order
     - one report per burst in an open window, a channel's reports in burst order (a report whose
       TOA fits a later burst of its channel is an error), no other report
   * - Report framing
     - four beats with ``tuser`` high, ``tkeep`` all ones except on the last payload beat,
       ``tlast`` on the last beat
   * - Stream protocol
     - output beats hold under backpressure, ``tkeep`` contiguous, no X on valid beats
   * - Reset
     - no ready or valid output while ``rst_ni`` is low, ``s_axis_tready_o`` high otherwise
   * - Sample count
     - ``CH_SAMPLE_COUNT`` equals the samples the driver saw accepted
   * - Progress
     - the watchdog fails a test when nothing moves for 150,000 cycles while reports or samples
       are outstanding

The modified Cramer-Rao bound is taken for a data-aided estimate over the 64 UW symbols on both
rails, 1 / (8 pi\ :sup:`2` xi 64 Es/N0) symbol\ :sup:`2` with xi = 1/12 + 0.35\ :sup:`2`
(1/4 - 2/pi\ :sup:`2`). It is 0.954/64 symbol at 10 dB and 1.511/64 symbol at 6 dB.

The same bound holds with the carrier ahead of the matched filter. Es/N0 is that of the burst
ahead of the filter (Burst format, Operating range), and the bound depends only on it and on the
pulse's bandwidth, not on the carrier. What the channelizer's filter cuts off at a large offset is
lost to the receiver, so it counts against the margin of 1.5 and not in the bound. That loss is
small. The timing information that passes the filter, the integral of f\ :sup:`2` times the
burst's power spectrum over the part of the band that the shifted filter keeps, is 79 % of the whole
at 0.24 of the symbol rate. That would raise the bound by a factor of 1.12, and by 1.04 for offsets
drawn evenly up to 0.25.

The reference model decodes each sent codeword with its own bounded-distance RS decoder and the
acceptance rule of the specification, so it predicts ``rs_fail`` and the corrected counts. It
assumes an error-free inner decoder on noise-free bursts. On noisy bursts it expects ``ok``, which
holds at rate 1/2 from 6 dB and at every rate from 10 dB.

Tests
-----

Every test below is in ``top_tests.txt`` and runs in CI on both builds. The channel is drawn at
random, and so are the symbol rate, UW select and ``ACQ_RANGE`` of every channel used.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Beyond the common checks
   * - ``clean``
     - one channel, three noise-free bursts, rate 1/2, RS(255,223), I = 1
     - sample count
   * - ``esn0_10``
     - as ``clean`` with four bursts at 10 dB
     - sample count
   * - ``esn0_6``
     - four bursts at 6 dB
     - sample count
   * - ``backpressure``
     - four bursts at 10 dB, ``tready`` high 30 % of cycles with 4,000-cycle stalls
     - latency not checked
   * - ``reset``
     - reset in the middle of the second of two bursts, with a register read and a sample in the
       first cycle after reset, then one good burst
     - ``ID`` read in that cycle, reset values, ``CH_OK`` and sample count afterwards
   * - ``back_to_back``
     - five bursts at the minimum guard of 8 symbols, 10 dB
     - sample count
   * - ``codes``
     - every inner rate with both RS codes, noise-free, the ten bursts stepping through I = 1 to
       ``MaxDepth`` in turn, the last one at I = ``MaxDepth``
     -
   * - ``rs_errors``
     - byte errors injected before the inner code, up to t, exactly t and t + 1 to t + 4 per
       codeword
     - ``rs_fail``, corrected counts and uncorrected bytes as predicted
   * - ``hdr_fail``
     - bad CRC, rate, k' and depth, each followed at minimum guard by a good burst
     - ``hdr_fail`` reports with the decoded fields
   * - ``rotation``
     - eight bursts whose UW, header and payload are turned by 0 to 3 quarter turns against the
       preamble
     - reported rotation equals the turn (counterclockwise, as multiplication by j), every
       rotation seen
   * - ``freq_edge``
     - offsets on both edges of ``ACQ_RANGE``, 10 dB
     -
   * - ``truncated``
     - carrier dropped 400 symbols into the payload, then a good burst at minimum guard
     - ``truncated`` report with header fields and TOA
   * - ``multichannel``
     - two bursts on every channel with random codes, I up to 2 and 10 to 15 dB, each channel
       fed one sample every 8 to 12 ``NumChannels`` cycles
     - sample counts
   * - ``same_cycle``
     - every channel ends a burst in the same round of the input, each channel fed one sample
       every 9 ``NumChannels`` cycles so that the input runs at the peak load
     -
   * - ``windows``
     - a burst before any window, one in a scheduled window and one in the queued next window
     - no report for the first, ``CH_DETECT`` = 2, ``CH_WIN_DISCARD`` = 0
   * - ``window_close``
     - a burst in a scheduled window and one after that window has closed, a free-running
       window armed and cancelled before a third burst, then a fourth burst in a new
       free-running window
     - no report for the second and third, ``CH_DETECT`` = 1 after each of them and 2 at the end
   * - ``pps``
     - three PPS edges inside a burst
     - every latch against the driver's count at E + 1, ``PPS_COUNT``
   * - ``disable``
     - enable cleared past the header, then a good burst after re-enabling
     - one ``truncated`` report, mode idle
   * - ``registers``
     - ``ID``, ``BUILD``, unmapped and unaligned addresses, a write to a read-only register, a
       third ``ARM``, ``ARM`` with ``CANCEL``, then ``clean``
     - SLVERR and OKAY as specified, window set bits in ``CH_STATUS``
   * - ``identity``
     - one burst at 10 dB with a random code, sent three times with a reset between: alone, with
       every other channel carrying short bursts at minimum guard at the peak input load (one
       sample every 9 ``NumChannels`` cycles per channel), and under random output stalls
     - the three reports equal in every field and payload byte
   * - ``hdr_fail_load``
     - a ``hdr_fail`` burst followed at minimum guard by a good one, alone and with every other
       channel loaded as in ``identity``
     - both reports equal between the two runs
   * - ``drop_toa``
     - output held until a long second burst overflows the ring, then a good burst, and again
       with silence in place of the first two bursts
     - a drop counted, ``truncated`` for the second burst, TOA and decoded fields of the good
       burst equal in both runs
   * - ``false_detect``
     - 150 symbols of noise at preamble power, then a good burst at minimum guard, and again with
       silence in place of the noise
     - ``CH_PEAK_FAIL`` counted, decoded fields of the good burst equal in both runs
   * - ``three_queued``
     - three short rate 7/8 bursts at minimum guard, the first report held until the second
       header is in, the second report held until the third header is in
     - ``CH_DROPPED`` = 0
   * - ``held_burst``
     - output held for the whole of a short rate 7/8 burst and released just as every other
       channel completes a header
     - ``CH_DROPPED`` = 0
   * - ``disable_points``
     - seven bursts in random order, each disabled at one point: waiting for the FFT result,
       collecting the FFT input, tracking before the UW, after the UW before the header is in,
       in the payload, and with the samples stopped before the UW and in the payload. Each is
       re-enabled, and a good burst follows the last
     - ``truncated`` for a disable past the UW (header fields 0 before the header is in),
       no report before it, mode idle with no disable pending
   * - ``window_cases``
     - a window armed after its ``open_at`` has passed, next windows queued while bursts run past
       the active window's close, a window armed after its close, then a burst outside any window
     - ``CH_WIN_DISCARD`` = 1, ``IRQ_STATUS.WINDOW`` set, both window sets empty afterwards,
       ``CH_DETECT`` = 3
   * - ``window_cancel_closed``
     - ``ARM`` with ``CANCEL`` of an already closed window: over an open scheduled window with the
       new close exactly at the cursor, over a free-running window, while a burst is tracked (new
       close before the burst, and inside it), and with a closed next window armed behind it. A
       new close one sample past the cursor is the control. Then a burst in a later window
     - ``CH_WIN_DISCARD`` one higher for each closed window and unchanged for the control,
       ``IRQ_STATUS.WINDOW`` likewise, both sets empty, no detection after a replacement, the
       tracked bursts and the last one reported
   * - ``firmware``
     - the station's calls at 256 ksym/s, UW 1 and an acquisition range of 0.125: a scheduled
       window around one burst, a burst after it closes, a free-running window, a PPS edge at a
       random symbol of the next burst
     - ``CH_DETECT`` = 2, window set bits, every latch, TOA less the latch against the true
       distance from the edge to the UW within one sample, a 48-bit sample count read under
       traffic, ``IRQ_STATUS`` and ``irq_o``
   * - ``reg_map``
     - every register of every channel after reset, unmapped addresses in every gap of the
       global and channel blocks and in blocks past the last channel, every mapped address plus 1
       to 3, writes to read-only registers, two read-write patterns, a write and a read
       accepted in one cycle on every read-write register, ``IRQ_STATUS`` and ``PPS_COUNT``,
       samples on channel numbers past the last, two PPS edges, then ``clean``
     - reset values, SLVERR with no effect on any register, fields as the header masks them,
       the old value for the read that meets a write, ``irq_o`` through enable, set and clear,
       ``STRAY_COUNT``, every latch
   * - ``counters``
     - on one channel an ``ok``, an ``rs_fail`` and a ``hdr_fail`` burst, a carrier drop, a burst
       with another UW, 300 symbols of noise above the threshold, a ring overflow at one sample
       per cycle past the header followed by a good burst, and a window that closed before it
       was armed
     - every channel counter stepped to its exact count (``CH_PEAK_FAIL`` and ``CH_DROPPED`` at
       least once), ``CH_DETECT`` equal to the sum of the outcomes, other channels at 0,
       ``REPORT``, ``WINDOW`` and ``DROP`` in ``IRQ_STATUS``
   * - ``disable_regs``
     - a disable in search, on the first read of acquire, after the acquisition samples, on the
       first read of track, past the header, past the header with the samples stopped, and after
       the burst with its report still in the decoders, in random order, while a second channel
       decodes a burst each time
     - one ``truncated`` report for the two payload points, the ``ok`` report for the last point,
       none otherwise, an enable written while the disable is pending is refused, counters,
       idle until enabled again, then a good burst
   * - ``reset_traffic``
     - reset with a burst on every channel and a report held under backpressure, a write, a read
       and a sample offered through reset, then ``clean``
     - all three accepted in the first cycle after reset, every register at its reset value,
       sample counts
   * - ``constant_payload``
     - bursts whose every data byte is 0x00 or 0xFF, and random payloads with a run of 64 or 200
       such bytes, back to back on every channel (eight in ``make test``, see Constant payloads)
     - ``CH_OK`` equal to the channel's bursts, ``CH_DROPPED`` 0
   * - ``constant_edge``
     - 64 rate 1/2 bursts at 6 dB whose every data byte is 0x00 or 0xFF, 0.2 to 0.25 of the
       symbol rate off with the acquisition range at 0.25 (16 in ``make test``)
     - as ``constant_payload``

The tests that repeat a burst with silence in place of the samples before it read the detection
point back from ``CH_DETECT`` while the samples arrive. After a hold-off or a failed peak test the
burst can be detected a few samples away from its detection in the silent run, which moves the
frequency estimate. ``drop_toa`` therefore holds the TOA and the decoded fields to the silent run,
and ``false_detect`` only the decoded fields.

``recover_alone`` sends a ``hdr_fail`` burst and a burst whose carrier drops 400 symbols into the
payload, each followed at minimum guard by a good burst, then the same good bursts with silence in
place of the failed ones, and holds the whole report to the silent run. It runs in ``make test``
from the known-issues list, because the burst after the ``hdr_fail`` burst reports its frequency
10 Hz and its Es/N0 0.25 dB off its silent run at seed 11, with the same TOA. The burst after the carrier drop
matches its silent run, because the truncated burst is held off to its last sample.

``drop_holdoff`` repeats the first run of ``drop_toa`` and requires that nothing is detected
between the first drop and the end of the overflowing burst. The drop comes in the payload, so
the burst is truncated with its header and detection is held off to its projected last sample
(Interface, Detection after a failed burst). ``make top-drop_holdoff BUILD=small SEED=11`` passes.

``holdoff_payload`` follows a failed burst through to its end. The burst is at rate 1/2 with about
2,200 payload symbols, and its data bytes are 0xAA in runs of 48 positions per codeword. At rate
1/2 that makes both rails alternate. The burst ends in ``hdr_fail`` (bad CRC) or in a ring overflow
under held output, and a good burst follows at minimum guard, with the threshold midway between
noise and preamble power. The header runs are noise-free and at 10 dB, each at an amplitude from
300 LSB and one from 700 or 850 LSB, and the overflow runs are noise-free and at 10 dB. A last run
sets ``CH_THRESHOLD`` to 1.75 times the noise power and puts 96 symbols of noise after the
``hdr_fail`` burst. An overflow run requires one detection in each burst's preamble and none
elsewhere, with ``CH_PEAK_FAIL`` and ``CH_UW_MISS`` at 0, because the burst is held off to its known
last sample. A header run checks the chain with the same verdict as ``holdoff_hdr_fail``: one
detection up to the end of the failed preamble, a link that finds the good burst no later than
119 symbols into its preamble and nothing after it, with ``CH_DETECT`` equal to the links plus 2
and ``CH_PEAK_FAIL`` equal to the links. Every run requires a correct report for the good burst.

``make run-top-holdoff_payload BUILD=small SEED=11`` on the chain rule: the five ``hdr_fail`` runs
had 15 to 18 failed links, and their good bursts were found from 254 samples before to 118
samples after their preamble start, every chain verdict clean. Both overflow runs detected once
in each preamble. On 415596a the test failed on one report, the ``hdr_fail`` burst of the last
run, whose Es/N0 read 12.00 dB for 10 dB, and it passes since the preamble moments (Demodulator,
Preamble moments).

Two tests cover the edge of the acquisition range (``ACQ_RANGE`` at 12.5 %, carrier offset at
+0.125 or -0.125 of the symbol rate on every burst).

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``holdoff_edge``
     - four pairs on each of eight channels at 64, 512, 128 and 256 ksym/s. A pair is a
       ``hdr_fail`` burst (bad header CRC, rate 1/2, RS(255,223), I = 1, k' from 48 to 64, data
       bytes 0xAA in three runs of 16 out of four, so both rails alternate) and a good burst of
       k' up to 16 after 8 guard symbols, both at one edge. Pairs alternate between noise-free and
       10 dB. ``CH_THRESHOLD`` is N + P/2, with N the noise power at 10 dB and P the weakest
       preamble's signal power
     - one report per burst (``hdr_fail`` for the first of a pair, exact payload for the second),
       the detections of the chain rule read from ``CH_DETECT`` as the samples arrive (see below),
       ``CH_OK`` and ``CH_HDR_FAIL`` equal to the pair count, ``CH_UW_MISS`` 0 and
       ``CH_DETECT`` less ``CH_PEAK_FAIL`` equal to twice the pair count. Every good burst is also
       dumped for the floating-point receiver
   * - ``late_esn0``
     - 48 of the shortest legal bursts (rate 7/8, RS(255,239), I = 1, k' = 1) on eight channels,
       each alone in a scheduled window of 32 symbols opening 100 symbols into the preamble,
       two per channel at each of 10, 14 and 20 dB. Timing is placed as in ``late_window``
     - every check of the common table, the Es/N0 limit of the Interface page included, and every
       burst ``ok``. The mean reported Es/N0 per level is printed

The results of ``holdoff_edge`` on the chain rule are given with the other tests of detection
after a failed burst.

``make top-late_esn0 BUILD=small SEED=11`` passes since the moments of a burst without the
preamble estimate restart 48 symbols after the UW (Demodulator page, Es/N0 after a late
detection). The means are 9.84, 14.11 and 19.38 dB at 10, 14 and 20 dB, and all 48 bursts end
``ok`` with every byte right. The margin is nil at this seed, because burst 21 (channel 5) reads
18.5 dB at 20 dB, exactly the lowest the limit allows. With the moments from the UW it read
17.75 dB and the test failed.

The Es/N0 sweep of the demodulator's unit test (Demodulator page, Amplitude, lock and Es/N0) is
started with::

  make unit-demod BUILD=small SEED=11 \
    SIM_ARGS="+verilator+rand+reset+2 +verilator+seed+11 +seed=11 +esn0_sweep"

Its mean, spread, range and count outside the tolerance at every level are those of the table on
the Demodulator page. The reading minus the true Es/N0 has a mean of -0.55, -0.60, -0.85 and
-1.45 dB at 12, 16, 20 and 24 dB, every burst is within the tolerance, and the run passes.

Detection after a failed burst
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Five tests put a good burst behind every failed burst, at the minimum guard of 8 symbols unless
the table says otherwise (Interface, Detection after a failed burst). Each runs eight channels at
64, 512, 128 and 256 ksym/s with ``ACQ_RANGE`` at 12.5 % of the symbol rate, four pairs per
channel. The failed burst is at rate 1/2 with RS(255,239), I = 1 and k' from 32 to 48, and its
data bytes are random or all 0xAA. With 0xAA both rails alternate from the header to the last 128
symbols, which are parity. The good burst has a random inner rate (rate 1/2 at 6 dB), a random RS
code, I = 1 and k' up to 16. Both bursts of a pair sit at one carrier offset, zero or either edge
of the range. Pair k of a channel takes combination k + 4 g of the six offsets and payloads, where
g counts the channels before it at the same Es/N0, so at every Es/N0 of a test each offset meets
both payloads.

``CH_THRESHOLD`` is 0 or 1 on the noise-free channels, the lowest values the register takes,
which act as 2. On the noisy channels it is 2N + 1 or 3N, with N the noise power. On the channels
marked 20 dB, every second failed burst has ten times the good burst's amplitude at the same noise
power, and the good bursts there are at 100 to 112 LSB.

.. list-table::
   :header-rows: 1

   * - Test
     - Failed burst
     - Channels 0 to 7 (Es/N0, threshold, 20 dB pairs)
   * - ``holdoff_hdr_fail``
     - a header with a bad CRC, rate, k' or depth, ``hdr_fail``
     - noise-free 0, noise-free 1 with 20 dB, 10 dB 2N, 10 dB 3N with 20 dB, 10 dB 2N with 20 dB,
       10 dB 3N, noise-free 1, noise-free 0 with 20 dB
   * - ``holdoff_uw_miss``
     - a UW other than the channel's, so the UW is missed and there is no report
     - as ``holdoff_hdr_fail``
   * - ``holdoff_truncated``
     - the carrier dropped at a random payload symbol, at least 64 from either end, ``truncated``
       with the header
     - noise-free 0, noise-free 1 with 20 dB, 10 dB 2N, 10 dB 3N with 20 dB, 6 dB 2N, 6 dB 3N
       with 20 dB, 10 dB 2N with 20 dB, 6 dB 2N with 20 dB
   * - ``holdoff_6db``
     - ``hdr_fail`` on the even channels and a UW miss on the odd ones
     - all at 6 dB, 2N on channels 0 to 3 and 3N on 4 to 7, 20 dB pairs on channels 2, 3, 6 and 7
   * - ``holdoff_spacing``
     - ``hdr_fail`` on channels 0, 1, 4 and 5, a UW miss on the others. On the noise-free channels
       the good burst comes 272 to 313 symbols after the failed one, evenly spread over the pairs,
       and on the noisy channels every second pair has that spacing
     - noise-free 0, noise-free 1, noise-free 0, noise-free 1, 10 dB 2N, 10 dB 3N, 6 dB 3N,
       6 dB 2N. Eight pairs per channel, two in ``make test`` (``+pairs=2``)

Every report must be as the reference model predicts, so every good burst must end ``ok`` with
every byte right and its Es/N0 within the limit of the Interface page. ``CH_DETECT`` is read as
the samples arrive, and each change is stamped with the count of samples accepted, so a stamp can
trail the detection point by a few samples. After a truncation past the header each pair must show
exactly one detection from the channel's search start to the end of the failed burst's preamble,
none from there to the failed burst's last sample, and exactly one from then to the end of the
good burst's preamble, with ``CH_PEAK_FAIL`` at 0. After ``hdr_fail`` and a UW miss the chain
rule applies instead:

- exactly one detection from the channel's search start to 16 samples past the failed burst's
  preamble,
- at least one from there to 119 symbols into the good burst's preamble (plus 64 samples for the
  stamp), the last of which is the good burst's own,
- none after a detection stamped 64 samples or more into the good preamble, because the first
  link inside the preamble holds preamble alone and passes, and none later than 119 symbols into
  it, up to the good burst's last sample.

With a threshold of 0 or 1 a detection can fall on the tail of the burst before, ahead of the next
preamble, so the first window begins at the sample after the previous good burst. At the end
``CH_OK`` and the failure's own counter must equal the pair count on every channel,
``CH_DROPPED`` must be 0, and ``CH_DETECT`` less ``CH_PEAK_FAIL`` must be twice the pair count,
because every link that does not start a burst fails its peak test. A detection after the last
burst is added to that count, because the 48 symbols that end the stream never fill its FFT
window. With a threshold of 0 or 1 the tail of the last burst gives one. The log has one ``HOLDOFF``
line per pair with its stimulus, outcome and detection points, and for the good burst the number
of preamble symbols in the FFT window of its detection.

``holdoff_edge`` checks its pairs in the same way.

The tests were run with ``make run-top-<name> BUILD=small SEED=11 SHORT=1`` on RTL with the chain
rule, the UW limit of 448 symbols and the withdrawn early UW miss on the data score (Early UW
miss on real bursts), and ``per.py counts`` on each folder.
Every good burst of every test ends ``ok`` with every byte right, and the floating-point receiver
decodes every one of them too. Over all of them the good burst is detected from 456 samples before
its preamble to 457 samples (114 symbols) into it, the latest after a failed burst 20 dB stronger.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Simulation CPU time
   * - ``holdoff_hdr_fail``
     - every pair passes. The ``hdr_fail`` report of burst 18 (channel 2, 10 dB, +0.125 of the
       symbol rate, rate field 6) reads 12.00 dB, above the 11.5 dB the Es/N0 limit allows. The
       revision with the energy hold-off reads the same burst as 12.00 dB
     - 140 s
   * - ``holdoff_uw_miss``
     - passes
     - 158 s
   * - ``holdoff_6db``
     - every pair passes. The ``hdr_fail`` report of burst 4 (channel 0, 6 dB, -0.125 of the
       symbol rate, k' field 0) reads 8.00 dB, above the 7.5 dB the limit allows
     - 151 s
   * - ``holdoff_edge``
     - passes, 3 to 6 failed links per pair
     - 176 s
   * - ``holdoff_spacing`` (2 pairs per channel)
     - every pair passes. On the noise-free channels 2 to 3 links land in the silence after the
       failed burst and fail, and the good burst is found by a link 430 samples before its
       preamble or detected within 5 samples of its start
     - 96 s
   * - ``chain_sweep`` (18 pairs)
     - passes. The good burst's detection holds 26 to 128 preamble symbols in its FFT window
     - 85 s

A first run counted the detection that the tail of the last burst gives with a threshold of 0 or 1
as a pass. With that detection left out, ``holdoff_uw_miss``, ``holdoff_spacing`` and
``holdoff_truncated`` were run again and pass, ``holdoff_truncated`` in 180 s. ``holdoff_hdr_fail``
was not run again, and its figures above are from the first run. The full ``chain_sweep`` has not
been run.

Chain sweep
^^^^^^^^^^^

``chain_sweep`` steps the chain of links across the next preamble. After ``hdr_fail`` the first
link is detected where search resumes, after the last header symbol, and the links then repeat
136 symbols apart. The test cuts the failed burst's payload to 264 - h symbols, so that with the
8-symbol guard the second link's FFT window ends h symbols into the good burst's preamble. The
header fails, so nothing after it is decoded and the cut changes no report. h takes every 8th
value from 0 to 128 and every value from 12 to 24, 28 points in all. Each point runs with the
failed burst 20 dB stronger than the good one, equal to it, and 10 dB weaker, noise-free and with
the weaker burst of the pair at 10 and 6 dB, at zero offset and at either edge of the range, which
makes 756 pairs. Channels 0, 3 and 6 are noise-free, 1, 4 and 7 at 10 dB, and 2 and 5 at 6 dB.
The cases of each level are shuffled and dealt to its channels in turn.

On each channel the weaker burst of every pair is at 100 to 110 LSB. The stronger failed burst
has ten times that amplitude and the stronger good burst the square root of ten times, both at the
same noise power. ``CH_THRESHOLD`` is 3N on the noisy channels and a quarter of the weaker
preamble's power on the noise-free ones. The failed burst has random data bytes, a random header
fault and k' from 32 to 48, and the good burst k' up to 8. The checks are those of the hold-off
tests, and the log ends with the count of failed pairs per Es/N0 and power ratio (``CHAIN``
lines).

The full sweep (``make top-chain_sweep BUILD=small SEED=11``, 3,860 s of CPU time), run while the
preamble load's clean test read the last block at 0.48 of a clean one instead of the final 3/4,
decodes all 756 good bursts, and so does the floating-point receiver (``per.py counts``). It fails on Es/N0 readings
alone, with 28 errors. 27 ``hdr_fail`` reports, 19 at 6 dB and 8 at 10 dB, read outside the
tolerance, which is the known scatter of a reading over the 46 header symbols, and so does good
burst 1375 (6 dB, k' = 3, detected about 50 symbols into its preamble without the preamble
estimate), which reads 4.25 dB. Every ``CHAIN`` line counts 0 failed pairs of 84. Bursts 165, 399
and 1289 follow a failed burst 10 dB weaker and are found by a link with 19 to 26 preamble symbols
in its FFT window. With the two-block preamble estimate that link searched to the UW limit and the
three bursts were lost. The short sweep in ``make test`` passes on the final RTL.

The Interface page does not say at which sample search resumes after ``hdr_fail``. We take the
sample after the Q-rail instant of the last header symbol, so if the block resumes later, every h
of the log is the true one less that delay. The ``HOLDOFF`` lines give the number of preamble
symbols actually in the FFT window of each good burst's detection, from the stamp, so the run
shows which points were reached.

``make top-chain_sweep`` runs the full sweep outside CI. It simulates about 100 pairs per
channel, so it can be shared between P runs of the binary on one seed, each in its own folder with
``+test=chain_sweep +parts=P +part=i`` for i from 0 to P - 1. ``make test`` runs 18 fixed pairs
(``+short``), six per level: the failed burst 10 dB weaker at h of 12, 16 and 24, equal at 40,
and 20 dB stronger at 104 and 112, with the offset rotating from case to case.

Three tests are too long for CI and run by name (``make top-<name>``).

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and extra checks
   * - ``full_load``
     - every channel at 512 ksym/s in real time (one sample per 280 or 281 cycles), three bursts
       each at minimum guard, ``CH_DROPPED`` must stay 0
   * - ``toa_rms``
     - 64 short bursts each at 6 and 10 dB (``+bursts=N`` changes the count), RMS TOA error
       against 1.5 times the bound. With 64 bursts the measured RMS itself scatters by about 9 %
   * - ``latency_worst``
     - every channel ends a rate 7/8 burst of RS(255,223) with k' = 223 and I = ``MaxDepth`` in the
       same round of the input. The samples come faster than real time (one every 4
       ``NumChannels`` cycles per channel) up to the last 32 symbols and at 64 ksym/s (one every
       2,246 cycles) from there. Every report is held to 23,000 cycles

``make test`` runs a short ``toa_rms`` with 16 bursts per Es/N0. The full run passes with
``make top-toa_rms BUILD=small SEED=11``: 1.408/64 symbol RMS at 6 dB (limit 2.27/64) and
0.993/64 at 10 dB (limit 1.43/64).

Long runs
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make top-full_load BUILD=large SEED=11``
     - passes on the final RTL: 96 reports, no sample dropped, worst latency 1,164 cycles, TOA RMS
       1.046/64 symbol at 12 dB. An earlier revision failed on one Es/N0 estimate (burst 52 on
       channel 17, 10.25 dB reported for 12.00 dB sent)
   * - ``make top-latency_worst BUILD=small SEED=11``
     - passes, worst latency 5,214 cycles over 8 channels with I = 4
   * - ``make top-latency_worst BUILD=large SEED=11``
     - passes on the final RTL, worst latency 7,801 cycles over 32 channels with I = 8. The codewords carry no
       errors. Reports leave 272 cycles apart, so the output of 1,784 bytes per report sets most
       of that figure

Chain after a failed burst
~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests put a good burst at the minimum guard of 8 symbols behind a failed one, on eight
channels at 64, 512, 128 and 256 ksym/s with ``ACQ_RANGE`` at 12.5 %. Even channels are
noise-free and odd ones at 10 dB unless the table says otherwise. Every report is held to the
reference model, matched to its burst by TOA, so the good burst must be ``ok`` with every byte
right and its Es/N0 within the limit of the Interface page. ``make test`` runs the number of
rounds per channel given in the Makefile (``SHORT_ARGS_chain_*``), and ``make top-<test>`` runs
four. Every good burst is dumped with all samples from the start of its search for the
floating-point receiver.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Beyond the report checks
   * - ``chain_runs``
     - ``hdr_fail`` bursts at rate 1/2, RS(255,239), I = 1, k' from 100 to 120, with a run of 8
       or 16 bytes of 0x00 or 0xFF at the start, in the middle (moved over 20 bytes) or at the
       end of the data. One case in 13 is k' = 40 with its last 8 data bytes 0x00
     - A detection that follows a tracked link comes where a UW miss puts it, at D + 544 +
       4 (k + 1) for a search that ended on tracked symbol k, which is the last symbol of a block
       from block 3 on or any symbol from 312 on, within 16 samples of polling. The log gives the
       tracked symbol on which each such search ended
   * - ``chain_runs_end``
     - the last 16 data bytes 0x00 or 0xFF at every inner rate, k' from 100 to 120, both bursts at
       0 Hz offset and with one carrier phase
     - as ``chain_runs``
   * - ``chain_carrier``
     - every data byte 0x00 (so the whole payload is a carrier), any rate, k' from 40 to 100.
       Even channels send it with a bad header, odd ones with a valid header. Channels 0, 1, 4
       and 5 are noise-free
     - behind the ``hdr_fail`` carrier the good burst may be lost, and only a report that does
       come is checked. Behind the valid one it must decode
   * - ``chain_windows``
     - the good burst in a scheduled window opening 64 or 117 symbols before its preamble and
       lasting 128 or 1,024 symbols, over the tail of a failed burst 20 or 10 dB stronger or
       10 dB weaker at equal noise. On channels 1, 3 and 5 the failed burst has its own slot
       window, which closes in its header, so the chain of links carries on past that close. The
       good bursts are at 10 dB, at 20 dB behind a weaker burst and noise-free on channels 6
       and 7
     - ``CH_WIN_DISCARD`` 0
   * - ``chain_run_window``
     - ``hdr_fail`` bursts with a CRC error at rate 1/2, RS(255,239), I = 1, k' from 100 to 120,
       whose last 24 data bytes are 0x00 or 0xFF, or whose whole payload is 0x00. No window is
       open while they start. A scheduled window opens on the constant symbols, so that its first
       detection point and FFT window lie on them, and it stays open past the good burst. The good
       burst continues the failed burst's carrier in phase and timing, or has its own
     - as ``chain_runs``, and the good burst must decode behind the payload of 0x00 too
   * - ``carrier_handover``
     - cases from ``dv/tests/cases/carrier_handover.txt``, which ``dv/model/carrier_handover.py``
       writes (``--pairs 16 --seed 11``). A ``hdr_fail`` burst with a CRC error, every data byte
       0x00 and a code (any inner rate, RS code, I up to 4) whose payload brings the link that
       passes on it to tracked symbol 360 to 760 when the good preamble begins. The good burst
       follows at the minimum guard, 1 to 4 bins away in steps of half a bin with both signs, or
       on the same carrier in two control cases, at its own phase and timing, with any inner
       rate, RS code and I up to 4. Case n runs on channel n mod 8, one case per channel and
       round, in a free-running window that is armed before the case's first sample. ``make
       test`` runs the six cases that the file marks (``+short``)
     - as ``chain_runs``, with the good burst's UW rotation held to 0 and the ``hdr_fail``
       report's Es/N0 not checked. The link on the payload must reach tracked symbol 328 before
       the good preamble (``placement case <n>``)
   * - ``weak_next``
     - a ``hdr_fail`` burst with a CRC error at 500 to 900 LSB and a good burst behind it 6 dB
       weaker, or 9 to 12 dB weaker on channels 2 and 5, within 2 bins of its carrier and 0 to 60
       symbols past the minimum guard, with ``CH_THRESHOLD`` at 0.6 of the good preamble's power
       (2 A\ :sup:`2`). On channels 0 to 5 every data byte of the failed burst is 0x00 and its
       code (any inner rate, RS code, I up to 4) gives a payload of 300 to 1,200 symbols. On
       channels 6 and 7 it has rate 3/4 to 7/8, RS(255,239), I = 1 and k' from 100 to 120, with 64
       bytes of 0x00 that end 0 to 4 bytes before its last data byte. Channel 6 reaches that run
       through the chain in a free-running window, and channel 7 through a scheduled window that
       opens on the run, so its first FFT window lies on the constant symbols. One pair per
       channel and round, 4 rounds, and ``make test`` runs the first (``+rounds=1``)
     - as ``carrier_handover``, without the placement check. The log gives the tracked symbol of
       the last link before each good preamble (``WEAK`` lines)

With the search rules of the Interface (data, carrier and neither blocks, the early end after
data and a returning carrier, and the hold past the last candidate), ``make test`` (``SHORT=1``,
seed 11) decodes every good burst of the chain tests: 16 of 16 in ``chain_runs``, 8 of 8 in
``chain_runs_end``, ``chain_carrier`` (where the good burst behind the ``hdr_fail`` carrier is now
required), ``chain_windows`` and ``chain_run_window``, and 16 of 16 in ``chain_coarse``.
``chain_runs`` and ``chain_windows`` still fail on the Es/N0 of one ``hdr_fail`` report each, and
both stay in the known-issue list. In ``chain_carrier`` the good burst on channel 6, whose carrier
is 0.006 cycle per symbol from the failed one, is found by the link on the carrier payload while
it holds, at tracked symbol 689, and decodes through the UW frequency path. The full runs below
were taken on revision ecf3108 with the earlier rule of six data blocks in a row and no hold, and
have not been repeated with the new rules, except that the full ``chain_runs_end`` (4 rounds)
decoded all 32 good bursts on the first form of the new rules, before a UW found while holding
took the UW frequency path. On that same form the full ``chain_carrier`` lost 6 of its 32 good
bursts and reported 2 as ``hdr_fail``, all behind the ``hdr_fail`` carrier and on other carriers
(README, Known issues).

The full runs of ``chain_carrier`` and ``chain_run_window`` (``make run-top-<test> BUILD=small
SEED=11``, 4 rounds) on the released RTL lose 6 of 32 and 1 of 32 good bursts. Every one is
behind a payload that is a carrier to its end and on a carrier of its own, the case that the
README lists as a known issue, and the full ``coarse_window`` decodes all 16 of its good bursts.
With the carrier follow (Demodulator page) the same full runs lose 1 of 32 and none. The burst
still lost is burst 17 of ``chain_carrier``, at 10 dB on a carrier 5.0 bins from the payload's, and
that run also keeps its failure on the Es/N0 of the ``hdr_fail`` report of burst 22. In the short
forms only burst 13 of ``chain_carrier`` changes. It is found while the search holds, and its TOA
error drops from -4.71 to 0.29 in 1/64 symbol.

``carrier_handover`` aims at that case. Every case puts the good preamble hundreds of symbols
behind the last UW candidate of the link that passed on the failed payload (tracked symbols 418
to 727 by the detection stamps), and its carrier 1 to 4 bins from the payload's, or on it in cases
10 and 15. The table gives the runs at seed 11, before and after the carrier loop followed the
carrier while a search holds (Interface, Detection after a failed burst), and with the preamble
reference seeded from the clean follow blocks (Frame sync page, Reported rotation). Both forms
fail before the follow, by losing good bursts. With the follow alone every good burst decodes with
every byte and field right except the UW rotation, and the runs of both builds give identical
reports. A good burst that the holding link finds then reports its rotation against the carrier
phase that the loop brought from the failed payload, which can be any of the four. With the seeds
every good burst of both forms decodes and reports rotation 0, and the test passes. The model
comparison passes on every run.

.. list-table::
   :header-rows: 1

   * - Run
     - Good bursts
     - Lost before
     - Lost with the follow
     - Wrong UW rotation with the follow
     - Lost or wrong UW rotation with the seeds
   * - ``make run-top-carrier_handover BUILD=small SEED=11 SHORT=1``
     - 6
     - 4 (cases 0, 1, 4 and 7), 2 more with a wrong rotation
     - 0
     - 4 (cases 1, 4, 7 and 13)
     - 0
   * - ``make run-top-carrier_handover BUILD=small SEED=11``
     - 16
     - 11 of the 14 on another carrier, 4 more with a wrong rotation
     - 0
     - 12
     - 0
   * - ``make run-top-carrier_handover BUILD=large SEED=11``
     - 16
     - not run
     - 0
     - 12
     - not run

After the change the full ``chain_carrier`` (32 pairs, small build) loses 1 good burst, burst 17
on channel 2, whose carrier is 5.0 bins from the failed payload's. The link on that payload
reaches the good preamble at about tracked symbol 324. A preamble 5 bins off turns by 0.62 of a
cycle over a search block, so it gives no carrier block, the hold lapses 124 symbols into it and
the next link comes too late.
The run also reads the ``hdr_fail`` report of burst 22 at 11.75 dB for 10 dB (Known issues).

The results on revision ecf3108 follow. ``chain_runs`` decoded all 16 good bursts and failed only
on the ``hdr_fail`` report of burst 22. ``chain_runs_end`` lost 3 of 8, bursts 7, 9 and 13 at
rates 5/6 and 7/8, where only about 75 to 91 symbols of parity follow the run before the good
preamble, and burst 3. ``chain_carrier`` passed, with 2 good bursts lost behind the ``hdr_fail``
carrier, which the test then allowed. ``chain_run_window`` lost 3 of 8 in its short run and 9 of
32 in its full run, every one after a link whose UW search ran to the limit, and the
floating-point receiver lost the same bursts.

.. list-table::
   :header-rows: 1

   * - Run
     - Good bursts
     - Lost by the block
     - Lost by the receiver
     - Other errors
   * - ``chain_runs``, 2 rounds
     - 16
     - 0
     - 0
     - Es/N0 of one ``hdr_fail`` report
   * - ``chain_runs_end``, 1 round
     - 8
     - 3
     - 3
     - none
   * - ``chain_carrier``, 1 round
     - 8
     - 2, behind the ``hdr_fail`` carrier
     - 2
     - none
   * - ``chain_windows``, 1 round
     - 8
     - 0
     - not counted, the comparison passes
     - Es/N0 of one ``hdr_fail`` report
   * - ``chain_runs``, 4 rounds
     - 32
     - 2 (bursts 35 and 39, behind the case of k' = 40)
     - 1
     - Es/N0 of one ``hdr_fail`` report
   * - ``chain_runs_end``, 4 rounds
     - 32
     - 21, of them 11 at rate 7/8
     - 21
     - none
   * - ``chain_carrier``, 4 rounds
     - 32
     - 5, behind the ``hdr_fail`` carrier
     - 5
     - Es/N0 of one ``hdr_fail`` report
   * - ``chain_windows``, 4 rounds
     - 32
     - 0
     - 0
     - none, passes

Before the early miss the block lost 4 of 16 good bursts in the short ``chain_runs``, 7 of 32 in
the full one, all 8 and 31 of 32 in ``chain_runs_end``, and it truncated the valid carrier bursts
of ``chain_carrier`` on channels 3 and 7. The early miss saves a good burst only when the link that
passed on the run tracks six whole blocks of data before the good preamble. Behind the case of
k' = 40 with its last 8 data bytes 0x00 the link that passes tracks from only about 55 symbols
before the good preamble, and at rates 3/4 and above the parity after a run at the end of the data
is about 90 symbols or fewer, less than six blocks. Both are the residual limit that the Interface
page states.

Weaker burst behind a held search
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``weak_next`` puts a good burst behind a carrier that a link has tracked since its first symbols,
so every level that the search takes from those symbols comes from the stronger payload. With the
level restart of the carrier follow (Interface, Detection after a failed burst) both forms pass
on revision 242f3f0, small build, seed 11. Every good burst decodes with every byte and field
right, 8 of 8 in ``make run-top-weak_next BUILD=small SEED=11 SHORT=1`` and 32 of 32 in the full
form (183 s of simulation), and ``dv/model/per.py counts`` finds no outcome that the block and the
floating-point receiver do not share. Before the restart (revision 25baa44) the test failed in
both forms
(``make run-top-weak_next BUILD=small SEED=11``, with and without ``SHORT=1``). The short form
lost 3 of its 8 good bursts (``lost burst 1``, ``lost burst 5``, ``lost burst 11``), and burst 9
ended ``truncated`` with its header fields read as 0. The full form lost 18 of 32 and truncated
1, all behind carrier payloads: every one of the 12 noise-free pairs and 7 of the 12 at 10 dB.
Every good burst behind a run decoded, because there the early UW miss ends the held search and
the next link takes its levels from the good preamble. The test dumps its good bursts for ``make
model-compare``.

Payload runs in the floating-point receiver
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``dv/model/payload_runs.py`` draws a ``hdr_fail`` burst (any inner rate, RS(255,239), I = 1, k' from
100 to 120) with a run of 8, 16 or 24 bytes of 0x00 or 0xFF at the end or in the middle of its data,
and a good burst at the minimum guard behind it, on the same carrier with continuous phase in half
of the draws and on its own otherwise (offsets within 0.04 of the symbol rate). ``--case chain``
lets the failed burst be detected and the chain reach the run, ``--case window`` opens a window on
the run, and ``--case carrier`` makes the whole failed payload 0x00. A good burst counts as kept
when it gives one ``ok`` report with every byte right. The table gives the good bursts lost of 200
per column, with the search rules and the carrier follow of the Interface and with the earlier
rule of six data blocks in a row and no hold (``--draws 200 --seed 11``).

.. list-table::
   :header-rows: 1

   * - Case
     - Noise-free
     - 10 dB
     - 4 dB
   * - chain, search rules and follow
     - 0
     - 1
     - 4
   * - chain, earlier rule
     - 57
     - 53
     - 41
   * - window, search rules and follow
     - 0
     - 0
     - 1
   * - window, earlier rule
     - 53
     - 48
     - 43
   * - carrier, search rules and follow
     - 0
     - 0
     - 7
   * - carrier, search rules without the follow
     - 45
     - 46
     - 43
   * - carrier, earlier rule
     - 133
     - 133
     - 132

The rows with the follow were taken on the floating-point receiver of the released RTL, the row
without it on that of the revision before the follow, and those with the earlier rule on that of
revision dcf906c. At 4 dB the good burst is at rate 1/2, and some of the losses there are its own
header or payload failing, as 2 of the same 200 do behind a random payload.

The same draws count the UW rotation of the kept good bursts. In the carrier case a link that
holds on the payload finds 176, 175 and 163 of them (noise-free, 10 dB, 4 dB), and with the
preamble reference seeded from the clean follow blocks (Frame sync page, Reported rotation) every
one reports the rotation sent. The other kept bursts are found by later links, and 2 of those at
4 dB report another rotation. In the chain and window cases 6 to 9 of 200 report another rotation
in every column, most of them found past the last candidate by a link that held on a run (README,
Known issues).

``--weaker`` puts the good burst that many dB below the failed one, which is then at 500 to 900 LSB,
within 2 bins of its carrier where the two carriers differ and 0 to 60 symbols past the minimum
guard, with ``CH_THRESHOLD`` at 0.6 of the good preamble's power and the noise at the good burst's
Es/N0. The table gives the good bursts lost of 64 per column (``--draws 64 --seed 11``) in the
receiver with the level restart of the carrier follow and in that of revision 25baa44, before it.

.. list-table::
   :header-rows: 1

   * - Case
     - Noise-free
     - 10 dB
     - 4 dB
   * - carrier, 6 dB weaker, level restart
     - 0
     - 0
     - 1
   * - carrier, 6 dB weaker, before
     - 64
     - 34
     - 32
   * - carrier, 12 dB weaker, level restart
     - 0
     - 0
     - 1
   * - carrier, 12 dB weaker, before
     - 64
     - 57
     - 37
   * - chain, 6 and 12 dB weaker, both
     - 0
     - 0
     - 2
   * - window, 6 dB weaker, both
     - 3
     - 0
     - 1
   * - window, 12 dB weaker, both
     - 1
     - 0
     - 0

Behind runs the restart changes no outcome, because there the early UW miss usually ends the held
search and the next link takes its own levels. The window draws that lose a weaker good burst
noise-free lose the same ones either way. In two of them (seeds 1100017 and 1100026 at 6 dB) the
last link ends in a UW miss and no later link finds the good burst. In the first that is the link
after the window's, early at tracked symbol 159, and in the second the window's own link, which
held on the run to tracked symbol 336. We have not traced them further. With the restart the 200-draw runs at equal power above
lose the same bursts as before, and a link that holds on a carrier payload finds 177, 176 and 161
of the kept ones, all with the rotation sent.

Links that hold part of a preamble
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``chain_coarse`` checks a good burst that is found by a link whose FFT window holds only the first
20 to 50 symbols of its preamble. The rest of that window holds the end of a failed payload, whose
power moves the peak of the parabola. A window full of preamble leaves at most about 0.3 of a bin,
but such a link can leave a coarse frequency more than one bin from the good burst's carrier, and
the burst must still decode.

Every channel carries pairs of a ``hdr_fail`` burst (bad header CRC, I = 1, k' up to 40) and a good
burst at the same amplitude. Even channels are noise-free and odd ones at 10 dB, where the failed
burst shares the good one's noise. ``ACQ_RANGE`` is 8 bins on channels 0, 1, 4 and 5 and 16 on the
others, and ``CH_THRESHOLD`` is 0.6 of the weakest preamble's power, so the failed payload keeps the
chain going. The two carrier offsets are drawn independently within 0.04 of the symbol rate.

We place the links with the chain rule of the Interface page. The first link is taken where search
resumes after the header, which we take as R, one sample after the I-rail instant of the first
symbol past the header, rounded down. The second link follows at R + 544. For a planned x from 21
to 50 symbols the test draws an inner rate and RS code whose payload runs from 140 symbols (past the
first link's window) to 264 - x symbols, and a guard of 272 - x symbols less the payload, so that
the second link's window ends x symbols into the good preamble, give or take one symbol of timing
offset. In the fixed case below, where R is sample 1,585, the block's first two links were stamped
at 1,590 and 2,133, a few samples of polling after R and R + 544. The floating-point receiver
resumes four samples before R.

Half of the pairs are drawn to provoke a coarse error. For these the testbench applies the
acquisition rule to the rendered samples itself (sums of four, a 128-point DFT, the peak within
``ACQ_RANGE``, the parabola and the peak test). It tries the carrier phases of both bursts in
eighths of a turn, from a random start, and keeps the first pair for which the second link's coarse
frequency is more than 1.1 bins from the good burst's offset with the link at R + 542, R + 544 and
R + 546. The peak test must pass there with 8 times the peak at least 1.1 times the total, and it
must fail with margin at R - 2, R and R + 2. If none of the 64 phase pairs qualifies, x, the code,
the payload and the offsets are drawn again, up to 64 times. The other pairs keep their first draw.

The first pair on channels 0 and 1 is a fixed case, noise-free and at 10 dB. Its failed burst is at
rate 2/3 with RS(255,239) and k' = 16 (197 payload symbols), at +0.01275 cycle per symbol, with the
I-rail instant of preamble symbol 0 at sample 120.0 of the search and its last sample at 2370. The
good burst follows 29 symbols beyond the minimum guard, at -0.00329 cycle per symbol, with its
preamble from sample 2520.8. The second link (D = 2129) then ends its window about 38 symbols into
the good preamble. Only the payload and the two phases are drawn, as above.

Every report is held to the reference model, so each good burst must be ``ok`` with every byte
right and its TOA, frequency and Es/N0 within the limits of the Interface page. The ``hdr_fail``
report is checked in every field but its Es/N0, which comes from the 46 header symbols alone
(Known issues). The detections must follow the chain rule of the hold-off tests, and
for a pair drawn for a coarse error the link that finds the good burst must hold x within 8
symbols. At the end ``CH_UW_MISS`` must be 0 on every channel and ``CH_DETECT`` less
``CH_PEAK_FAIL`` must be twice the pair count. The log has one ``CHAIN`` line per pair with the
planned x, the coarse error that the testbench predicts at R + 544, both outcomes and the detection
stamps. ``make test`` runs two pairs per channel (``+rounds=2``), and ``make top-chain_coarse``
runs eight. Every good burst is dumped for the floating-point receiver.

On the final RTL the short run in the small build loses none of its 16 good bursts, 9 of which
were drawn for a coarse error above 1.1 bins, every pair keeps the chain rule, and the model
comparison passes with no burst lost by either receiver. On the estimate with short blocks at its
own phase (Demodulator page, Preamble frequency estimate) the short run gives the same result, 9
of its 16 good bursts drawn above 1.1 bins. The test's draws seldom reach the 2.5 to 7.6 bins that
the estimate now takes out, which the demodulator unit test's coarse set covers instead.

.. list-table::
   :header-rows: 1

   * - Run
     - Good bursts
     - Drawn for a coarse error
     - Lost by the block
     - Lost by the receiver
   * - ``make run-top-chain_coarse BUILD=small SEED=11 SHORT=1``, final RTL
     - 16
     - 9
     - 0
     - 0
   * - ``make run-top-chain_coarse BUILD=small SEED=11``, final RTL
     - 64
     - 33
     - 0
     - 0

Windows that open on another burst's payload
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``coarse_window`` checks a good burst B whose first detection comes from a scheduled window that
opens on the payload of an earlier burst A, which no window caught. The FFT window of that
detection ends 8 to 20 symbols into B's preamble and holds A's last payload symbols and the guard
besides, so the coarse frequency can land several bins from B's carrier, and B must still decode.

The cases are read from ``dv/tests/cases/coarse_window.txt``, which ``dv/model/coarse_window.py``
writes (``--cases 16 --seed 11``). A is a ``hdr_fail`` burst (bad header CRC, I = 1) at 0.5 to 2
times B's amplitude, and B follows it at the minimum guard of 8 symbols plus the timing offset.
Both carrier offsets are drawn within 0.04 of the symbol rate. The script renders the two bursts
as the testbench does, runs the energy detector from the first sample and applies the acquisition
of the floating-point receiver at the window's ``open_at``. A draw is kept when the detection
falls at ``open_at``, the peak test passes with 8 times the peak at least 1.02 times the total and
the coarse frequency is 2.5 to 7 bins from B's offset. Even cases are noise-free. Odd cases are at
6 dB with A sharing B's noise, and 12 of 16 draws of the model's noise must also land in that
range. ``ACQ_RANGE`` is 16 bins. ``CH_THRESHOLD`` is 0.6 of the weaker burst's preamble power
noise-free, and halfway between the noise and that power at 6 dB.

The first case is a fixed one. A is at rate 2/3 with RS(255,223), k' = 37 and
785 symbols, at 179 LSB and +0.0150 cycle per symbol, with the I-rail instant of preamble symbol 0
at sample 400.98. B is at rate 5/6 with RS(255,239), k' = 5 and I = 2, at 358 LSB and -0.0225 cycle
per symbol, with its preamble from sample 3575.50, and the window opens at sample 3080, so that the
FFT window holds 11.9 symbols of B's preamble. Only A's data, spare bits and CRC bit and the two
phases are drawn, until the coarse error is 3.91 bins.

Each round puts one case on each of eight channels. A channel is enabled before the case's first
sample, so that the groups of four start there, and its window closes with B's last sample. After
the round every channel is disabled and its windows are cancelled. The testbench runs the
detector and the acquisition rule itself on the samples it sent and logs the detection point and
the coarse error in one ``COARSE`` line per case, with the detection stamps. Noise-free both must
agree with the file to 0.02 bin (``placement case <n>``). B's report is held to the reference
model in every field, its UW rotation included. ``make test`` runs the first round
(``+rounds=1``), and ``make top-coarse_window`` runs all 16 cases.

The test passes. In every case the block's first detection is stamped at ``open_at``, and every
good burst decodes with every field and its rotation right. The short run takes about 26 s of
simulation in the small build and the full run about 60 s.

.. list-table::
   :header-rows: 1

   * - Run
     - Cases
     - Lost
   * - ``make run-top-coarse_window BUILD=small SEED=11 SHORT=1``
     - 8
     - 0
   * - ``make run-top-coarse_window BUILD=small SEED=11``
     - 16
     - 0

Both rows were taken on revision 3c32757.

Real bursts behind blocks that read as data
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``uw_block_miss`` checks that the early UW miss (Interface, Tracking) never ends the search of a
real burst whose first detection holds its preamble. It has three parts, and in each every burst
must give exactly one report, ``ok`` and right in every field and byte, as the scoreboard holds
any report to the reference model.

The first part takes bursts whose UW starts so that four search blocks of nearly all UW chips end
before the symbol that confirms it. Tracked symbol k is taken at D + 546 + 4k, and the window is
placed so that the first UW chip falls on tracked symbol 16, 17, 32 or 33, which opens it 87 to
104 symbols into the preamble. Such a UW can read as two data blocks and then, with its chips
turned by the residual frequency that the held loop carries, two blocks that are not. The bursts
are at 10 dB with the carrier ahead of the receive filter at 0.05 to 0.08 of the symbol rate
either way, k' = 1 and I = 1 with the inner rate and RS code drawn, and a drawn UW rotation. The
UW patterns go over the eight channels in order from a drawn first one, so each is sent on two
channels. ``CH_UW_MISS`` must stay at 0 on every channel (``uw_miss ch <n>``), and a report that
matches no burst fails the test (``spurious``). Every pattern is sent because they differ here.
Of the four, the last UW blocks of UW 1 at these placements come nearest to the data limit.

The second part places a scheduled window on the payload of a burst A that no window caught, a
few symbols before the next burst B, as ``coarse_window`` does, so that the first detection passes
its peak test with a coarse frequency 5 to 7 bins off B's carrier. The cases are read from
``dv/tests/cases/uw_block_miss.txt``, which ``dv/model/uw_block_miss.py`` writes
(``--cases 16 --seed 11``) with the rules of ``dv/model/coarse_window.py``: x from 8 to 14
symbols, noise-free for even cases and 10 dB for odd ones, where 12 of 16 draws of the model's
noise must also land in the range. Such a coarse error turns the first preamble blocks into data
blocks until the loop takes the early frequency on tracked symbol 49. A case whose first detection
passes its peak test must leave ``CH_UW_MISS`` unchanged (``uw_miss case <n>``). The testbench
logs a ``UW BLOCK`` line per case with the coarse error it computes on the samples sent and both
counters.

The third part replays 16 fixed late bursts placed as in the first part, read from
``dv/tests/cases/uw_block_late.txt``. ``dv/model/uw_block_late.py`` draws them with UW 1, which
was the only pattern to come near the data limit there in the floating-point receiver. It renders
each burst with the testbench's channel model and noise generator in the same order of
operations, so the quantized samples are the same, and runs the receiver with the second
early-miss case of revision 25baa44, which took any two blocks that are not data after two data
blocks. A draw is kept when that rule ends the search early inside the UW (on tracked symbol 79
or 95) and the current receiver decodes the burst, which happens in about 1 draw in 220. Of the
first 32 such draws (``--cases 32 --seed 11``), the file holds the 16 lost by the RTL of revision
25baa44, and its header gives the command that writes it. Each case carries its noise seed, which
the testbench takes as the whole seed of its generator, and the sum of |I| + |Q| over its
samples, which the testbench checks (``samples fixed case <n>``). The cases run eight at a time,
one per channel, and each channel is first disabled until idle, so the groups of four start on
the case's first sample and D lies where the file puts it. Every case must decode and leave
``CH_UW_MISS`` unchanged (``uw_miss fixed case <n>``).

The cases run first, one round of eight at a time, and leave every channel idle for the late
windows. The fixed late bursts run last, so the draws of the other parts do not depend on them.
``make test`` runs 8 cases, 128 late bursts (``+rounds=1 +bursts=128``) and the 16 fixed bursts,
in about 3 min 40 s of simulation in the small build, and ``make top-uw_block_miss`` runs all 16
cases, 512 bursts and the 16 fixed bursts in about 12 min.

Rotation of links tracked early in the preamble
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``rotation_early_link`` runs the bench of ``coarse_window`` on links that track B from 8 to 20
symbols into its preamble at 6 dB, and checks B's UW rotation. Such a link loads the preamble
estimate on tracked symbol 97 and runs on it for about 175 symbols before the middle of the UW, so
the estimate's frequency error can turn the NCO by more than 45 degrees there. B's report must
still give the rotation sent.

The cases are read from ``dv/tests/cases/rotation_early_link.txt``, which
``dv/model/rotation_early_link.py`` writes (``--draws 256 --cases 64 --seed 11``). The script
draws A, B and the window as ``coarse_window.py`` does for its 6 dB cases, but any coarse error up
to 7 bins will do. It adds B's UW rotation, data and spare bits, and the seeds of the testbench's
noise generator for A and B (``fixed_noise_key``). With these it renders the samples exactly as the
testbench sends them and runs the floating-point receiver on them. Cases on which the receiver
finds the UW peak in another quadrant than the rotation sent come first, each line with a comment
that gives the receiver's result, and the others follow in draw order. B is at rate 1/2 to 3/4,
with k' from 4 to 24 and I = 1 or 2, so that 6 dB decodes. Every check of ``coarse_window``
applies, and B's report is held to the reference model in every field. ``make test`` runs the
first round (``+rounds=1``, cases 0 to 7), and ``make top-rotation_early_link`` runs all 64. Both
tests dump B with every sample from the case's first one, so ``dv/model/per.py counts`` can run
the floating-point receiver on the bursts of a run.

On the current RTL the test fails on the two cases that come first, and it is listed in
``dv/tests/known_issues.txt``. The block reads rotation 2 for 3 on case 0 and 0 for 3 on case 1,
the quadrants in which the receiver finds the UW peak, because a burst with the preamble estimate
loaded reports the peak's quadrant against the NCO. Every good burst decodes, every link is the one at
``open_at`` and every other rotation is right. The floating-point receiver, which now takes the
rotation of every burst against the preamble reference, reports the rotation sent on all 64
bursts that the full run dumped.

.. list-table::
   :header-rows: 1

   * - Run
     - Cases with a UW miss behind a passed first detection
     - Late bursts not ``ok``
     - Other errors
   * - ``make run-top-uw_block_miss BUILD=small SEED=11 SHORT=1``
     - 0 of 8, case 5 failed its peak test on the testbench's noise and was decoded by the next link
     - 0 of 128
     - Es/N0 of 2 late bursts (8.25 dB for 10 dB)
   * - ``make run-top-uw_block_miss BUILD=small SEED=11``
     - 0 of 16, case 5 as above
     - 0 of 512
     - Es/N0 of 8 late bursts (8.00 to 8.25 dB for 10 dB)
   * - ``make run-top-uw_block_miss BUILD=small SEED=11 SHORT=1``, on 3d853d1
     - 6 of 8 (coarse errors 5.48 to 6.89 bins), case 7 (5.25 bins) found its UW
     - 0 of 128
     - The same
   * - ``make run-top-uw_block_miss BUILD=small SEED=11``, on 3d853d1
     - 12 of 16 (5.02 to 6.89 bins), cases 7, 11 and 12 (5.00 to 5.25 bins) found their UW
     - 0 of 512
     - Es/N0 of 8 late bursts

Revision 3d853d1 is the one before the second case of the early UW miss took a third block that
is not data, or a carrier block, and forgot the data blocks before the early frequency. There each
burst whose first search ended early on its own preamble was decoded by the next link, 136 symbols
later in its preamble. The drawn late bursts gave no early miss at seed 11 on either revision,
so only the fixed bursts reproduce a UW lost inside its own blocks.

.. list-table::
   :header-rows: 1

   * - Run
     - Fixed late bursts not ``ok``
     - Fixed late bursts with a UW miss
   * - ``make run-top-uw_block_miss BUILD=small SEED=11 SHORT=1``, on 9056e61
     - 0 of 16
     - 0 of 16
   * - ``make run-top-uw_block_miss BUILD=small SEED=11``, on 9056e61
     - 0 of 16
     - 0 of 16
   * - The same target with the testbench of 9056e61 on revision 25baa44
     - 16 of 16, no report
     - 16 of 16

Of the 32 draws that the floating-point receiver lost under the rule of revision 25baa44, its RTL
lost 21 and decoded 11, because these blocks lie close to the data limit, where the block and the
floating-point receiver can read a block differently. The late part's low Es/N0 readings are those
of ``late_esn0_short``, and ``dv/tests/known_issues.txt`` lists the two of the short run.

     - Cases
     - Another rotation
     - Simulation CPU time
   * - ``make run-top-rotation_early_link BUILD=small SEED=11 SHORT=1``
     - 8
     - cases 0 and 1
     - 26 s
   * - ``make run-top-rotation_early_link BUILD=small SEED=11``
     - 64
     - cases 0 and 1
     - 238 s
   * - ``make run-top-rotation_early_link BUILD=large SEED=11 SHORT=1``
     - 8
     - cases 0 and 1, read as in the small build
     - 56 s

Case 9 at 6 dB is not a first detection with a coarse error on the block. The testbench's noise
takes its peak test to 0.99, and the next link, 136 symbols later, decodes the burst.

Constant payloads
~~~~~~~~~~~~~~~~~

A burst whose data bytes are all 0x00 is a carrier from its first payload symbol to its last,
because the format has no scrambler, the RS parity of zeros is zero and the 171/133 code turns
zeros into constant output. Bytes of 0xFF give the opposite point, and only their RS parity
breaks it. Such a stretch puts as much signal on the cross rails as on the decision rails, so the
lock detector's surplus moves only while a decision activity over the earlier symbols is high
(Demodulator page, Amplitude, lock and Es/N0). ``constant_payload`` checks that these bursts decode like any other.

.. list-table::
   :header-rows: 1

   * - Payload
     - Settings
   * - every data byte 0x00, or every data byte 0xFF
     - every inner rate at 10 dB and rate 1/2 at 6 dB, both RS codes, k' from 1 to 16 or the full
       223 or 239, the carrier at 0 Hz or at either edge of ``ACQ_RANGE``, I from 1 to
       ``MaxDepth``
   * - random data bytes with a run of 64 or 200 bytes of 0x00 or 0xFF
     - the same, with k' large enough for at least 8 random bytes on either side of the run

A run lies in the bytes as they are sent, where byte j is byte j / I of codeword j mod I, so that
it reaches the air as one stretch of constant symbols whatever I is. ``make
top-constant_payload`` sends the whole cross product of the first row with I stepping through 1
to ``MaxDepth`` (144 bursts) and 24 bursts of the second, with both run lengths and values in
each of the six rate and Es/N0 settings, over every channel. ``make test`` runs 12 bursts of the
first row and 4 of the second (``+short``). They cover every inner rate, both values at either
Es/N0, both RS codes, both edges and the full k' at I from 1 to 4 in the small build, on eight
channels (0, 4 and so on up to 28 in the large build).

The channels run at 64, 512, 128 and 256 ksym/s in turn with ``ACQ_RANGE`` at 12.5 % of the
symbol rate, and each keeps one amplitude range, 12.5 % wide, from 160 to 850 LSB. The bursts are
dealt out longest first, each to the channel with the fewest samples so far, and follow each
other with guards of 8 to 32 symbols. Each channel gets one sample every 9n to 12n cycles, with n
the number of channels in use, so the input runs at the peak load.

Every report is held to the reference model, matched to its burst by TOA, so every burst must
end ``ok`` with every byte right and every field within the limits of the Interface page. The
test reads ``CH_OK`` and ``CH_DROPPED`` of each channel at the end, and logs a ``CONSTANT`` line
per burst with its outcome. Every burst is dumped with the samples from the one after the
previous burst's last sample, where the channel's search starts again, and ``make model-compare``
runs ``per.py counts`` on all of them.

The results below come from the RTL before the gate, whose surplus moved on every symbol. ``make
run-top-constant_payload BUILD=small SEED=11 SHORT=1`` fails, with 11 of the 16 bursts
``truncated`` and 5 ``ok``. Nothing else is wrong: every burst gets its report, and TOA, frequency
and Es/N0 are within their limits on every report. The 52 errors are the status, byte count and
payload of each truncated burst, its report arriving before its last sample, and ``CH_OK`` on all
eight channels. ``make top-constant_payload BUILD=small SEED=11`` truncates 104 of the 168
bursts in the same way.

.. list-table::
   :header-rows: 1

   * - Bursts
     - Truncated, short run
     - Truncated at 10 dB, full run
     - Truncated at 6 dB, full run
   * - Every byte 0x00 or 0xFF, full k'
     - 6 of 6
     - 60 of 60
     - 12 of 12
   * - Every byte 0x00 or 0xFF, k' up to 16
     - 3 of 6
     - 12 of 60
     - 5 of 12
   * - Run of 200 bytes
     - 2 of 2
     - 10 of 10
     - 2 of 2
   * - Run of 64 bytes
     - 0 of 2
     - 1 of 10
     - 2 of 2

On both runs the floating-point receiver with the surplus moving on every symbol truncates exactly
the bursts the block truncated, and with the gate it decodes every burst. The short run takes about 190 s and the
full run 1,150 s of simulation CPU time.

On the current RTL ``make run-top-constant_payload BUILD=large SEED=11 SHORT=1`` passes, all 16
bursts ``ok``, and ``per.py counts`` on its dump finds no burst failed by either side. Its longest
payload, every byte 0xFF at rate 1/2, 6 dB, I = 8 and k' = 223, is 14,272 constant symbols before
the parity, and a symbol trace keeps the block's tau within 0.05 sample of the floating-point
receiver's over the whole burst. It is the burst that needs the timing loop's rounding
(Demodulator page, Timing). With truncating shifts emulated in the receiver it fails on every
codeword, and so do 9 of the 12 rate 1/2 payloads of 0xFF bytes with k' of 223 or 239 in the dump
of the full large run, all of which decode with rounding.

``constant_edge`` sends such payloads where the carrier loop is most likely to slip. The carrier
lies 0.2 to 0.25 of the symbol rate off, either way, with the acquisition range at 0.25, where the
preamble estimate leaves the largest residual frequency. Every burst is rate 1/2 at 6 dB, every
data byte is 0x00 or 0xFF in turn, both RS codes alternate, and k' lies between 16 and 48 with I
of 1 or 2, because a slip comes within the first hundred or so payload symbols and a longer burst
only costs time. ``make top-constant_edge`` sends 64 bursts and ``make test`` 16
(``+bursts=16``). The channels, levels, checks and dump are those of ``constant_payload``.

On the RTL before the carrier loop's constant-stretch rule (415596a, with the test of 0f504c3)
``make run-top-constant_edge BUILD=small SEED=11 SHORT=1`` fails with 2 of its 16 bursts
``rs_fail`` (bursts 8 and 12, 0x00 at 0.21 and 0.23 of the symbol rate), both decoded by the
floating-point receiver with the rule, and ``make top-constant_edge BUILD=small SEED=11`` fails
with 3 of 64 (bursts 14, 19 and 58). On 88d2402 the short form passes, every burst ``ok``, and
the full run still fails on burst 19 alone (0xFF, RS(255,239), k' = 35, -0.2498 of the symbol
rate). The receiver fails the same burst and decodes the other 63, so ``per.py counts`` on the
dump passes. On that burst the phase is already about 20 degrees off when the run starts, and the
decision flips keep the activity at 30 or 31 until the walk has passed 45 degrees (README, Known
issues).

Report estimates
~~~~~~~~~~~~~~~~

Eight tests hold the Es/N0 and the UW rotation of the report to the Interface page where the other
tests seldom go: far from zero offset with the carrier ahead of the matched filter, and after a
detection late in the preamble. In the first four and the last two every report also gets every
check of the common table, so every payload must decode with every byte right. ``make test`` runs the short
form given in the Makefile (``SHORT_ARGS_<test>``), and ``make top-<test>`` the full one.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Beyond the common checks
   * - ``esn0_offset``
     - rate 1/2, RS(255,239), k' = 20, I = 1, amplitude 400 LSB, on eight channels at 256 ksym/s
       with ``ACQ_RANGE`` at 32 bins and a free-running window, each burst after 200 to 300
       symbols of its own noise and with the carrier ahead of the matched filter. A round sends
       offsets of 0, 0.05, 0.10, 0.15, 0.20 and 0.24 of the symbol rate with both signs, at 10 dB,
       20 dB and noise-free. Then bursts drawn at 14 to 20 dB and 0.06 to 0.25 of the symbol rate,
       alternately positive and negative. Two rounds and 24 drawn bursts by name, one round and 4
       in ``make test`` (``+rounds=``, ``+drawn=``)
     - none, the log has one ``ESN0 OFFSET`` line per burst with its reading
   * - ``late_esn0_short``
     - k' = 1 and I = 1 with a random inner rate and RS code, 10 dB, offsets of 0.05 to 0.08 of the
       symbol rate with either sign, ``ACQ_RANGE`` at 16 bins, on eight channels at 64, 512, 128 and
       256 ksym/s. Each burst is alone in a scheduled window of 32 symbols that opens 50 to 100
       symbols into its preamble, with the timing placed as in ``late_window``. 192 bursts by name,
       64 in ``make test`` (``+bursts=``)
     - Es/N0 from 8.5 to 11.5 dB, the mean and range in the log
   * - ``esn0_short_offset``
     - bursts drawn as in ``late_esn0_short`` but with the carrier ahead of the matched filter at
       0.05 to 0.1 of the symbol rate. Each channel alternates a window that opens at most 16
       symbols into the preamble with one that opens 50 to 100 symbols in. 192 bursts by name, 64
       in ``make test`` (``+bursts=``)
     - none, the common checks hold every report's Es/N0 to the limit. The log gives the mean and
       lowest reading for each kind of window and one ``ESN0 SHORT OFFSET CASE`` line per miss
   * - ``late_rotation``
     - noise-free, random inner rate and RS code, k' from 1 to 16, I = 1, offsets up to 0.12 of the
       symbol rate with either sign, ``ACQ_RANGE`` at 16 bins, channels and windows as in
       ``late_esn0_short`` but opening 105 to 119 symbols into the preamble. Three bursts in four
       are sent with r = 0, and every fourth with r = 1, 2 and 3 in turn. 128 bursts by name, 48
       in ``make test`` (``+bursts=``)
     - reported rotation equal to the r sent, ``CH_WIN_DISCARD`` 0
   * - ``esn0_hdr_offset``
     - channels as in ``esn0_offset``, random inner rate and RS code, k' from 1 to 20, I = 1, the
       header's CRC byte broken, 14 to 20 dB, offsets of 0.125 to 0.18 of the symbol rate with
       both signs on every channel. 96 bursts by name, 16 in ``make test`` (``+bursts=``)
     - every check of the common table on the ``hdr_fail`` report except the latency, which counts
       from a sample the bench does not know. The log gives every reading and their mean error
   * - ``late_rotation_noise``
     - rate 1/2, random RS code, k' from 1 to 8, I = 1, 4.5 to 7 dB, offsets up to 0.08 of the
       symbol rate with either sign, channels as in ``late_esn0_short``. Each channel alternates a
       window opening 25 to 104 symbols into the preamble with one opening 105 to 119 symbols in,
       and turns the rotation sent every second burst, so both kinds of window see every rotation.
       192 bursts by name, 64 in ``make test`` (``+bursts=``)
     - the rotation of every report that matches a burst, whatever its status, equal to the r
       sent. Below 10 dB no other field is checked, as in ``late_window``
   * - ``esn0_hdr_fail``
     - the header's CRC byte broken, random inner rate and RS code, k' from 1 to 20, I = 1, at 6,
       10, 14 and 20 dB and noise-free, with the carrier ahead of the matched filter at up to 0.18
       of the symbol rate with both signs, ``ACQ_RANGE`` at 32 bins, amplitudes of 160 to 607 LSB,
       on eight channels at 64, 512, 128 and 256 ksym/s. Each burst follows 200 to 300 symbols of
       its own noise alone in a scheduled window of 32 symbols, which opens at most 16 symbols into
       the preamble or 30 to 100 symbols in. 128 bursts by name, 32 in ``make test``
       (``+bursts=``)
     - every check of the common table on the ``hdr_fail`` report except the latency, at every
       level, and the rotation (always 0 here). The log gives each reading against the Es/N0 sent, and the count outside the limit
       and the mean and deviation of the error by level and kind of window
   * - ``rotation_late_6db``
     - rate 1/2, random RS code, k' from 1 to 16, I = 1, 6 dB and one burst in four at 5 dB,
       offsets up to the edge of ``ACQ_RANGE`` (16 bins on four channels, 32 on the other four)
       with one in eight on the edge, amplitudes of 160 to 607 LSB, channels as in
       ``late_esn0_short``. Each channel alternates a window opening 25 to 104 symbols into the
       preamble with one opening 105 to 119 symbols in and turns the rotation every second burst,
       so both kinds of window see every rotation. 256 bursts by name, 48 in ``make test``
       (``+bursts=``)
     - every check of the common table at both levels, so every burst must end ``ok`` with its
       payload and carry the rotation sent. The log counts the rotations read by kind of window
       and rotation sent, and the test writes ``rotations.txt`` for ``per.py rotation``

``esn0_offset`` and ``esn0_short_offset`` fail in ``make test`` and are in the known-issues list.
``late_esn0_short`` and ``esn0_hdr_offset`` pass since the preamble moments. ``late_rotation_noise`` passes since the rotation
reference reads the point a sample before tau, starts again from symbol 16 and serves every burst
(Frame sync, Reported rotation).
``late_rotation`` passes since frame sync reports the rotation against the preamble reference
(Frame sync, Reported rotation). The table gives the runs with ``SEED=11``, and for the last two
tests also the full runs with ``SEED=12`` and ``SEED=13``. Every payload of every run decoded with
every byte right (a ``hdr_fail`` report carries none) except the one ``hdr_fail`` named below, and
every TOA and frequency that a test checks was within its limit, so the errors are the readings
and rotations listed. The CPU times were taken on the shared machine under a load of about twice
its cores, and three times for the last two tests.

.. list-table::
   :header-rows: 1

   * - Run
     - Reports outside the limit
     - Simulation CPU time
   * - ``make run-top-esn0_offset BUILD=small SEED=11 SHORT=1``
     - 5 of 40. At 20 dB 18.00 dB at 0.20 of the symbol rate and 18.25 and 15.75 dB at 0.24, at
       10 dB 8.25 dB at 0.24, and a drawn burst 16.25 dB for 18.50 dB at 0.20 (15.75 dB read 16.00
       dB on the estimate with six 16-symbol blocks)
     - 179 s
   * - ``make top-esn0_offset BUILD=small SEED=11``
     - 14 of 96, 10 of the 72 in the rounds (next table) and 4 of the 24 drawn, all at 0.20 to
       0.24 of the symbol rate and all low, for example 16.00 dB for 20 dB at -0.24, 8.25 dB for
       10 dB at 0.24 and 16.25 dB for 19.25 dB at +0.239
     - 419 s
   * - ``make run-top-late_esn0_short BUILD=small SEED=11 SHORT=1``
     - 1 of 64. Burst 55 (rate 7/8, RS(255,239), window 59 symbols into the preamble, +0.071 of
       the symbol rate) reads 8.25 dB. The mean is 9.72 dB and the others read 9.00 to 10.50 dB
     - 190 s
   * - ``make top-late_esn0_short BUILD=small SEED=11``
     - 0 of 192. The mean is 9.82 dB and the readings 8.50 to 11.50 dB
     - 467 s
   * - ``make run-top-esn0_short_offset BUILD=small SEED=11 SHORT=1``
     - 1 of 64. Burst 60 (rate 2/3, RS(255,239), window 94 symbols into the preamble, +0.087 of
       the symbol rate) reads 7.75 dB. The means are 9.45 dB with the windows at most 16 symbols in
       and 9.50 dB with the late ones. The floating-point receiver reads 7.88 dB for burst 60 on
       the samples of the run and 8.48 to 10.63 dB for the others
     - 76 s
   * - ``make top-esn0_short_offset BUILD=small SEED=11``
     - 4 of 192, reading 8.00 or 8.25 dB: one of the 96 with the window at most 16 symbols in
       (11 symbols, +0.052 of the symbol rate) and three of the 96 late ones (70 to 94 symbols in,
       +0.083 to +0.087). The means are 9.46 and 9.40 dB. The floating-point receiver reads the
       same four at 7.99 to 8.22 dB and three others at 8.44 to 8.46 dB
     - 242 s
   * - ``make run-top-esn0_short_offset BUILD=large SEED=11 SHORT=1``
     - the same 64 readings as in the small build
     - 170 s
   * - ``make run-top-late_rotation BUILD=small SEED=11 SHORT=1``
     - 0 of 48. Before the preamble reference 6 of 48, five bursts sent with r = 0 reporting r = 1
       or 3 and one sent with r = 2 reporting 3, with windows 109 to 119 symbols in
     - 152 s
   * - ``make top-late_rotation BUILD=small SEED=11``
     - 0 of 128. Before the preamble reference 14 of 128, with windows 107 to 119 symbols in
     - 368 s
   * - ``make run-top-late_rotation BUILD=large SEED=11 SHORT=1``
     - not run with the preamble reference. Before it the same 6 of 48 bursts as in the small build
     - not run
   * - ``make top-late_rotation BUILD=large SEED=11``
     - not run with the preamble reference. Before it the same 14 of 128 bursts as in the small
       build
     - not run
   * - ``make run-top-esn0_hdr_offset BUILD=small SEED=11 SHORT=1``
     - 2 of 16 on 1f9f97b, with the seeded taps and the filter loss. Before them 16 of 16, all low
       by 1.75 to 5.00 dB and by 3.23 dB on average, for example 15.00 dB for 20 dB at +0.163 of
       the symbol rate
     - 36 s
   * - ``make top-esn0_hdr_offset BUILD=small SEED=11``
     - 7 of 96 on 5905557, with the seeded taps and the filter loss, 0.40 dB low on average. Before
       them 94 of 96, with every reading low and 3.40 dB low on average, the worst 13.50 dB for
       19.75 dB at -0.176
     - 188 s
   * - ``make run-top-esn0_hdr_offset BUILD=large SEED=11 SHORT=1``
     - the same 16 readings as in the small build
     - 67 s
   * - ``make run-top-late_rotation_noise BUILD=small SEED=11 SHORT=1``
     - 0 of 64 on 1f9f97b. Before the change of the rotation reference 2 of 64, both with the
       window 119 symbols in: r = 3 read as 2 at 4.50 dB and r = 0 read as
       1 at 6.00 dB
     - 102 s
   * - ``make top-late_rotation_noise BUILD=small SEED=11``
     - not run since the change of the rotation reference. Before it 6 of 192, all among the 96 windows opening 105 to 119 symbols in (113 to 119), none among
       the 96 opening 25 to 104 symbols in
     - 293 s
   * - ``make run-top-late_rotation_noise BUILD=large SEED=11 SHORT=1``
     - not run since the change of the rotation reference. Before it the same 2 of 64 bursts as in
       the small build
     - 211 s
   * - ``make run-top-esn0_hdr_fail BUILD=small SEED=11 SHORT=1``
     - 2 of 32, both at 20 dB in late windows: 17.50 dB (37 symbols in, -0.067 of the symbol rate)
       and 18.25 dB (81 symbols in, +0.033). The error is -0.23 dB on average with a deviation of
       1.00 dB
     - 68 s
   * - ``make top-esn0_hdr_fail BUILD=small SEED=11``
     - 7 of 128. Four at 20 dB read 1.75 to 2.50 dB low (three in late windows) and three at 6 dB
       read 1.75 to 2.25 dB high. Burst 105 (6 dB, window 94 symbols in, +0.176 of the symbol
       rate) also reports r = 3 for 0. The error is -0.25 dB on average with a deviation of 0.91 dB
     - 263 s
   * - ``make top-esn0_hdr_fail BUILD=small SEED=12``
     - 12 of 128, at every level and in both kinds of window, from 2.50 dB low (11.50 dB for 14 dB)
       to 1.75 dB high. Burst 55 (6 dB, window 34 symbols in, -0.143 of the symbol rate) also
       reports r = 3 for 0. The error is -0.26 dB on average with a deviation of 0.95 dB
     - 265 s
   * - ``make top-esn0_hdr_fail BUILD=small SEED=13``
     - 5 of 128, three at 20 dB 1.75 to 2.50 dB low and two at 6 dB (7.75 and 4.25 dB). The error
       is -0.16 dB on average with a deviation of 0.87 dB
     - 278 s
   * - ``make run-top-rotation_late_6db BUILD=small SEED=11 SHORT=1``
     - 0 of 48
     - 90 s
   * - ``make top-rotation_late_6db BUILD=small SEED=11``
     - 3 of 256, each a report of another rotation with the window 110 to 116 symbols in (3 of the
       128 windows opening 105 to 119 symbols in), every burst ``ok`` with its payload
     - 470 s
   * - ``make top-rotation_late_6db BUILD=small SEED=12``
     - 10 of 256. Another rotation on 8 of the 128 windows opening 105 to 119 symbols in, and two
       readings high by 1.75 dB (7.75 dB for 6 dB, 6.75 dB for 5 dB)
     - 504 s
   * - ``make top-rotation_late_6db BUILD=small SEED=13``
     - 9 of 256. Another rotation on 4 of the 128 windows opening 105 to 119 symbols in, four
       readings high by 1.75 dB, and burst 47 (5 dB, window 105 symbols in) ending ``hdr_fail``
       because its header decoded with bit errors, which the floating-point receiver also gives
     - 516 s

``esn0_hdr_fail`` failed in ``make test`` on 415596a and passes since the preamble moments
(``make test`` on d5cad11). ``rotation_late_6db``
passes in ``make test`` and fails in every full run above, so its share of wrong rotations is
measured only by name. These eight runs were taken on the RTL of 415596a. Over the three seeds the
block reported another rotation on 15 of the 384 windows opening 105 to 119 symbols in (8 of about
286 at 6 dB and 7 of about 99 at 5 dB) and on none of the 384 opening 25 to 104 symbols in.

Both tests dump their bursts, so the floating-point receiver runs on the same samples. A
``hdr_fail`` burst leaves the groups of four of the energy detector at the phase of its cursor,
which the bench does not know, so ``esn0_hdr_fail`` dumps a search start of -1 after the first
burst of each channel and ``per.py`` runs a channel's bursts in order, each from the phase at which
the receiver's search of the burst before stopped. ``per.py rotation`` compares the rotation
reported with the one sent, by kind of window, and reads the block's rotations from the
``rotations.txt`` of ``rotation_late_6db``::

  cd dv/model
  python3 per.py esn0 ../../build/small/tests/esn0_hdr_fail
  python3 per.py rotation ../../build/small/tests/rotation_late_6db

On the samples of the runs above the receiver reads Es/N0 outside the limit on 4 of the 32
``hdr_fail`` reports of the short run and on 6, 14 and 7 of the 128 of the full runs at seeds
11, 12 and 13. Its readings are not rounded, and on every noisy burst they lie within 0.8 dB of
the block's. It reports r = 3 for 0 on the same two ``hdr_fail`` bursts as the block. In the
full ``rotation_late_6db`` runs it reports another rotation on 17 of the 384 windows opening 105 to
119 symbols in (10 at 6 dB, 7 at 5 dB), 14 of them the block's too, and on none opening 25 to 104
symbols in. The block's Es/N0 readings there are within 0.45 dB of the receiver's.

The readings of the rounds of the full ``esn0_offset`` run are below in dB, by offset as a fraction
of the symbol rate, four bursts per cell with two of each sign.

.. list-table::
   :header-rows: 1

   * - Sent
     - 0
     - 0.05
     - 0.10
     - 0.15
     - 0.20
     - 0.24
   * - 10 dB
     - 9.75 to 10.00
     - 9.25 to 10.00
     - 9.25 to 10.00
     - 9.50
     - 8.75 to 9.50
     - 8.25, 8.25, 8.25, 8.50
   * - 20 dB
     - 19.50 to 20.00
     - 19.25 to 19.75
     - 19.00
     - 18.75 to 19.00
     - 17.50, 18.00, 18.50, 18.75
     - 16.00, 16.75, 17.50, 18.25
   * - noise-free
     - 30.50 to 33.75
     - 29.75 to 31.50
     - 29.00 to 30.00
     - 27.00 to 28.00
     - 26.50 to 27.50
     - 17.75, 23.25, 24.00, 24.75

The drawn bursts at 14 to 20 dB read 0.25 to 1.25 dB low up to 0.2 of the symbol rate, and 1.0
to 3.0 dB low beyond it, where four of the seven miss.

The TOA of every ``esn0_offset`` report is within its limit. Its RMS error is measured by
``toa_offset`` below.

The floating-point receiver reads Es/N0 as the Demodulator page gives it, with the equalizer's
taps seeded from the loop frequency and the amplitude and the filter loss added to the reading.
``dv/model/per.py esn0`` runs it on the bursts that a test dumped and holds each report above
4 dB to the limit of the Interface page, for example::

  make run-top-late_esn0_short BUILD=small SEED=11 SHORT=1
  python3 dv/model/per.py esn0 build/small/tests/late_esn0_short

The receiver's readings are not rounded, while the block reports 0.25 dB steps, so a reading of
8.43 dB counts as outside here and may be reported as 8.50 dB. The table gives the receiver of
this revision on the samples of each run with ``SEED=11``. A test's samples do not depend on the
RTL. The error is the reading minus the Es/N0 sent.

.. list-table::
   :header-rows: 1

   * - Run
     - Reports outside the limit
     - Error, mean and range
   * - ``make top-late_esn0 BUILD=small SEED=11``
     - 0 of 48
     - -0.09 dB, -1.14 to +1.10 dB
   * - ``make run-top-late_esn0_short BUILD=small SEED=11 SHORT=1``
     - 1 of 64, burst 55 (8.30 dB)
     - -0.23 dB, -1.70 to +0.80 dB
   * - ``make top-late_esn0_short BUILD=small SEED=11``
     - 1 of 192, burst 96 (11.79 dB, window 60 symbols in, +0.065 of the symbol rate)
     - -0.12 dB, -1.32 to +1.79 dB
   * - ``make run-top-esn0_short_offset BUILD=small SEED=11 SHORT=1``
     - 1 of 64, burst 60 (8.17 dB)
     - -0.17 dB on time and -0.26 dB late, -1.83 to +1.11 dB
   * - ``make top-esn0_short_offset BUILD=small SEED=11``
     - 2 of 192, burst 60 (8.28 dB) and burst 100 (8.43 dB, window 10 symbols in, +0.052 of the
       symbol rate)
     - -0.19 dB on time and -0.33 dB late, -1.72 to +1.09 dB

``esn0_offset``, ``esn0_hdr_offset``, ``esn0_10`` and ``esn0_6`` do not dump their samples, so
``per.py`` cannot run on their bursts from this revision. On their samples with ``SEED=11``,
written out by a change to the bench that is not part of this revision, the receiver reads
Es/N0 outside the limit on 3 of the 96 reports of the full ``esn0_offset`` (17.41 to 18.04 dB
at 19.25 and 20 dB and 0.24 of the symbol rate, 1 of the 40 of the short form), on 7 of the 96
``hdr_fail`` reports of the full ``esn0_hdr_offset`` (six 1.53 to 2.47 dB low and 19.41 dB for
17.00 dB, 1 of the 16 of the short form) and on none of the 8 reports of ``esn0_10`` and
``esn0_6``.

TOA spread with the carrier ahead of the filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``toa_offset`` repeats the measurement of ``toa_rms`` on the channel of the Burst format page. It
sends the bursts of ``toa_rms`` (rate 1/2, RS(255,239), k' up to 8, I = 1) on one channel with
``ACQ_RANGE`` at 32 bins, with the carrier ahead of the matched filter and an amplitude of 160 to
675 LSB, so that the amplitude plus four standard deviations of the noise stays in range at 6 dB.
The offsets cover the whole range evenly. The range up to 0.25 of the symbol rate is cut into
eight equal bands, burst k draws its magnitude in band k mod 8, and its sign is random. The RMS error at
each Es/N0 is held to 1.5 times the bound, as in ``toa_rms``. Every other check of the common table
applies except Es/N0, which ``esn0_offset`` covers on this channel. The log gives the error of
every burst and the RMS in each band, and the test writes ``per_bursts.txt`` and
``per_results.txt`` like the tests against the floating-point receiver, so that ``per.py counts``
runs the receiver on the same samples. ``make test`` runs 16 bursts per Es/N0, and
``make top-toa_offset`` runs 64 (``+bursts=``).

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Simulation CPU time
   * - ``make run-top-toa_offset BUILD=small SEED=11 SHORT=1``
     - passes, RMS 1.906/64 symbol at 6 dB (limit 2.267/64) and 1.013/64 at 10 dB (limit
       1.430/64)
     - 296 s
   * - ``make top-toa_offset BUILD=small SEED=11``
     - fails on decoding alone. The RMS is 1.915/64 at 6 dB and 1.257/64 at 10 dB, within the
       limits, and every TOA and frequency is within its limit. One of the 64 bursts at 6 dB does
       not decode: burst 62 (+0.219 of the symbol rate) ends ``rs_fail``, and the floating-point
       receiver on the same samples fails it as well
     - 1,108 s

The RMS passes over the whole range, but it grows with the offset, and above 0.125 of the symbol
rate it is beyond the limit at 10 dB in the block and in the floating-point receiver alike. The
table gives the full run by quarter of the range, 16 bursts in each, in 1/64 symbol.

.. list-table::
   :header-rows: 1

   * - Offset
     - Block at 6 dB
     - Receiver at 6 dB
     - Block at 10 dB
     - Receiver at 10 dB
   * - 0 to 0.0625
     - 1.33
     - 1.39
     - 0.85
     - 0.69
   * - 0.0625 to 0.125
     - 1.46
     - 1.56
     - 0.79
     - 0.67
   * - 0.125 to 0.1875
     - 1.95
     - 2.31
     - 1.58
     - 1.57
   * - 0.1875 to 0.25
     - 2.64
     - 2.48
     - 1.58
     - 1.50
   * - Limit
     - 2.27
     - 2.27
     - 1.43
     - 1.43

Burst for burst the block's error differs from the receiver's by 0.50/64 RMS at 6 dB and 0.33/64
at 10 dB, so the block does what the design pages describe. The receiver alone over 400 bursts
(``bdm_model.py --toa 10 --before-filter --bursts 400``, and the same at 6 dB) gives 1.318/64 at
10 dB and 1.889/64 at 6 dB over the whole range. The growth comes from a bias that noise does not
cause. On noise-free bursts at 0.24 of the symbol rate the receiver's error is within 0.2/64 when
the UW's last I chip falls on a sample and reaches 1.8/64 to 2.3/64 when it falls halfway between
two, whatever the carrier phase (UW 0 and 2). Halfway between samples it is up to 0.7/64 at 0.10
and 0.5/64 to 2.0/64 at 0.15 and 0.20, against at most 0.6/64 on the default channel at any
offset. These runs called ``render`` with ``before_filter`` and ``bdm_receiver.receive`` directly.
The UW peak is found by a parabola through the
metrics of neighbouring timing phases, corrected by a table computed for the raised cosine, and
behind the receive filter an offset burst's pulse is no longer a raised cosine.

Tests against the floating-point receiver
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests take whatever the block reports and record one outcome per burst. A burst counts as
good only when its report says ``ok`` and every byte is right. A report belongs to the oldest
burst of its channel whose true TOA lies within four symbols of the reported one, and a burst
that gets no such report counts as an error. Each test writes every burst to ``per_bursts.txt``
(its parameters, its data bytes and the exact 12-bit samples the driver sent) and the block's
outcomes to ``per_results.txt``. ``dv/model/per.py`` then runs the floating-point receiver on
the same samples, so block and model are compared burst for burst. Where the two part on a
burst, ``+trace_channel=<n>`` on the simulator command line writes a line to ``symbols.txt`` for
every demodulator record of channel n, with tau, the UW flag, the derotated interpolants at tau
and tau + T/2, the lock, the NCO phase and frequency after the update, mu and the timing
integrator, to set against the receiver's own state symbol by symbol.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``sweep``
     - 36 bursts on four channels at 64, 512, 128 and 256 ksym/s with ``ACQ_RANGE`` at 12.5 % of
       the symbol rate, twelve each noise-free, at 10 dB and at 6 dB. Within each level the
       frequency sits on both edges of the range, at zero and at random points, and the timing
       offset steps through a whole symbol. Random inner rate, RS(255,223), k' from 8 to 48
     - noise-free and 10 dB bursts must end ``ok`` with every byte right. At 6 dB the block may
       fail at most 2 m + 2 bursts, where m is the model's failure count on the same bursts
   * - ``per_short``
     - 16 bursts at rate 1/2 and 3 dB and 16 at rate 7/8 and 7 dB, RS(255,223) with k' = 64,
       I = 1, spread over every channel
     - the block may fail at most 2 m + 2 bursts, as above
   * - ``late_window``
     - 112 bursts on eight channels at 64, 512, 128 and 256 ksym/s with ``ACQ_RANGE`` at 12.5 % of
       the symbol rate, each alone in a scheduled window of 32 symbols. The window opens on the
       last group boundary at or before 0, 24, 32, 60, 80, 100 or 119 symbols into the preamble,
       so D lies at most that far in. Every offset meets both edges of the range, zero and a
       random offset, noise-free, at 10 dB and twice at 6 dB. The timing offset puts the
       receiver's symbol instants before the UW (D + 546 + 4n) in each quarter of the symbol in
       turn, one quarter centred on the half-symbol point. Random inner rate (up to 3/4 at 6 dB),
       RS(255,223), k' from 8 to 24
     - noise-free and 10 dB bursts get every check of the common table, report latency included.
       At 6 dB the block may fail at most 2 m + 2 bursts, as above. ``CH_WIN_DISCARD`` stays 0
   * - ``late_4db``
     - 256 bursts at 4 dB on eight channels at 64, 512, 128 and 256 ksym/s with ``ACQ_RANGE`` at
       12.5 % of the symbol rate, each alone in a scheduled window of 32 symbols placed as in
       ``late_window``. Half the windows open on time, at 0, 8, 16 or 24 symbols into the
       preamble, where the preamble estimate is loaded, and half late, at 32, 72, 105 or 119
       symbols. Each of eight rounds (``+rounds=``) has every offset at both edges of the range,
       at zero and at a random offset. Rate 1/2, RS(255,239), I = 1, k' from 1 to 4, one
       amplitude per channel and ``CH_THRESHOLD`` at 2.25 times the noise power
     - the late windows may not lose more headers than the on-time ones, so the test fails when
       the 95 % interval of the difference between the two loss rates lies wholly above zero.
       The block may fail at most 2 m + 2 bursts, as above. ``CH_WIN_DISCARD`` stays 0
   * - ``per``
     - one inner rate and Es/N0 on every channel, set by ``+rate=``, ``+esn0=`` (0.25 dB steps),
       ``+bursts=`` and ``+kprime=``, otherwise drawn as in ``per_short``
     - none by itself, ``make per`` compares the PER curves

Every burst of these tests has a random carrier phase, timing offset and UW select, and each
channel keeps one amplitude range (160 to 850 LSB, 12.5 % wide) so that its detection threshold
suits all its bursts. ``per_short``, ``sweep``, ``late_window`` and ``late_4db`` are in
``top_tests.txt``.
``make test`` runs them with the other top-level tests and then ``make model-compare``, which runs
``per.py counts`` on their noisy bursts and on every good burst of the four hold-off tests.
``per`` runs only under ``make per`` (see Packet error rate).

The floating-point receiver demodulates every burst of the stretch it is given, in order, and
resumes its search after each one as the Interface page says (Detection, and Detection after a
failed burst). After a normal end, or a truncation past the header, it restarts at the sample
after the burst's last sample with E\ :sub:`L` at zero. After ``hdr_fail``, a UW miss or a
truncation before the header it goes on from the cursor with the detector state that the burst's
own FFT window left, so a pending detection becomes the next link at once. ``per.py`` then takes
the first report within four symbols of the dumped burst's true TOA. With the chain rule in the
RTL and in this receiver, ``make model-compare BUILD=small SEED=11`` passes after the short runs of
``per_short``, ``sweep``, ``late_window`` and ``late_4db`` and the full runs of the four hold-off
tests. Block and model fail none of their compared bursts, except 1 and 3 of the 96 in
``late_4db``. ``per.py counts`` also passes on the short runs of ``chain_windows``, ``chain_runs``,
``chain_sweep``, ``holdoff_spacing``, ``chain_runs_end`` and ``chain_carrier``. Block and model
lose the same 2 of 8 good bursts in ``chain_runs_end`` and the same 1 of 8 in ``chain_carrier``,
and none elsewhere.

``late_window`` dumps each burst's window and the sample where the channel's search began, so
the model detects inside the same window with the same groups of four. The hold-off tests of
the previous section dump only their good bursts, each with every sample from the point where
its channel's search began, so the floating-point receiver meets the failed burst first and
follows the hold-off rule of the Interface page before it can detect the good one. ``make
model-compare`` compares all of their good bursts, not only the noisy ones, with the same limit
of 2 m + 2. ``make top-late_window
BUILD=small SEED=11`` passes with the carrier loop's late-detection rule (see the Demodulator
page, Late detection). All 112 bursts end ``ok`` with every byte right, the 28 bursts at 10 dB
have a TOA RMS error of 0.95/64 symbol and the worst report latency is 734 cycles. At 6 dB
neither the block nor the model fails any of the 56 bursts (``make model-compare``), and their
TOA errors differ by 0.75/64 symbol RMS. The simulation takes 272 s. ``make top-late_window
BUILD=large SEED=11`` gave the same figures in 407 s before the timing loop rounded its shifts and
has not been rerun since. The bursts are drawn alike in both builds
and only move to channels 0, 4 and so on up to 28. With the UW frequency estimate of frame sync,
before the carrier loop dropped the entry gear's integrator after it, the small-build run gave the
same figures, and neither the block nor the model (which applies the estimate too) failed any of
the 6 dB bursts. We did not rerun the large build.

On the carrier loop before that rule the same run failed, always with the window 80 or more
symbols into the preamble. Two 10 dB bursts lost lock after the UW and ended ``truncated``, a
third at the edge of the range ended ``rs_fail``, two noise-free bursts read an Es/N0 of 15 and
11 dB, and at 6 dB the block failed three bursts that the model decoded, one more than the limit
of 2 allows.

``late_4db`` asks whether a burst that misses the preamble estimate pays for it at low Es/N0. A
header counts as lost when the burst gets no report, a ``hdr_fail`` report, or a report whose inner
rate, RS code, k' or I differ from the header sent, and a burst that fails later in its payload
keeps its header. We compare the late and the on-time windows by the difference of their loss
rates, with a 95 % interval built from the two Wilson score intervals (Newcombe's method). The
late windows fail the test only when that interval lies wholly above zero, and the log gives both
counts and the interval. ``per.py counts`` prints the same header counts for the floating-point
receiver, which applies the UW frequency estimate of the Interface page (Tracking) to every burst
that misses the preamble estimate.

With 128 bursts on each side, 5 late losses against none on time fail the test, and so do 9
against 2. The short run of ``make test`` (``+rounds=3``, 48 bursts on each side) fails at the
same counts, which there stand for loss rates of 10 % and more.

The figures below were taken with the UW frequency estimate of frame sync, before the carrier loop
dropped the entry gear's integrator after that estimate, and have not been taken again since.

.. list-table::
   :header-rows: 1

   * - Run
     - Late headers lost
     - On-time headers lost
     - Difference and 95 % interval
     - Bursts failed, block and model
   * - ``make top-late_4db BUILD=small SEED=11``
     - 0 of 128
     - 0 of 128
     - 0, -2.91 % to +2.91 %
     - 0 and 2 of 256
   * - ``make run-top-late_4db BUILD=small SEED=11 SHORT=1``, the short run of ``make test``
     - 1 of 48
     - 1 of 48
     - 0, -8.98 % to +8.98 %
     - 2 and 3 of 96

Both pass, and so does the model comparison. The two headers lost in the short run are
``hdr_fail`` at 0 and at 119 symbols, and the model loses the same two. In the full run the model
loses one on-time header (no report with the window at the preamble start) and truncates one
payload, on bursts the block decodes. The full run takes 410 s and the short one 176 s of CPU
time.

After the carrier loop dropped the entry gear's integrator, only the short run was taken again. It
passes with 0 of 48 late headers and 1 of 48 on-time headers lost (difference -2.08 %, interval
-10.90 % to +5.52 %). The block now decodes the burst at 119 symbols that it lost before, and the
model still loses it. Block and model fail 1 and 3 bursts of 96, and the model comparison passes.

We also ran the test with four rounds (``+rounds=4``) on the RTL before the UW frequency estimate,
with ``CH_THRESHOLD`` then at 2.5 times the noise power. It lost 2 of 64 late headers (windows at
32 and 72 symbols, both at -0.125 of the symbol rate) and none of 64 on time, a difference of
+3.1 % with an interval of -3.0 % to +10.7 %, so it passed. The model lost the same counts on
those bursts. With the estimate in place and the threshold still at 2.5 times, the full run lost 2
of the 32 bursts whose window opened at the preamble start, in the block and the model alike,
because the long average had not reached the threshold when the window closed. The test has used
2.25 times since.

``make top-sweep BUILD=small SEED=11`` passes since the preamble frequency estimate and the UW's
residual angle went in. With the UW frequency estimate, before the entry gear change, it still
passed with no failure at any level in the block or the model. Before them, one 10 dB burst at rate 1/2 ended as ``hdr_fail`` after its
UW was found, and at 6 dB the block failed one of its twelve bursts (``hdr_fail`` at rate 5/6)
where the model failed none. The figures below were taken before that change. ``per_short`` passed with
``make top-per_short BUILD=small SEED=11``: the block failed one burst of 32 (``hdr_fail`` at
rate 1/2 and 0.12 cycle per symbol) and the model none. Over these 44 noisy bursts
(``per.py counts --noisy-only`` on both test folders) the TOA errors of block and model differ by
0.72/64 symbol RMS, against 1.48/64 and 1.36/64 for the errors themselves, so the two receivers
stamp the same bursts alike.

Packet error rate
~~~~~~~~~~~~~~~~~

``make per BUILD=small`` runs ``per`` at five Es/N0 points for each inner rate (``PER_POINTS``,
``PER_BURSTS`` bursts per point, ``PER_JOBS`` simulations at once) and then ``per.py per``, which
runs the model on every dumped burst. For the block and for the model it fits a logistic curve in
Es/N0 to each rate's outcomes by maximum likelihood and reads the 1 % crossing from the fit. The
target is a difference of at most 0.5 dB at every inner rate. When no point of a rate lies at or
below 1 %, or none above it, the crossing is reported as outside the grid and the target fails.
The tables also go to ``build/<build>/per/results.txt``.

``make per-bracket BUILD=small`` is the release run. It takes 200 bursts at two points per inner
rate (``PER_BRACKET``): 3.0 and 4.0 dB at rate 1/2, 3.5 and 4.5 dB at 2/3, 4.5 and 5.5 dB at 3/4,
5.5 and 6.75 dB at 5/6, 6.0 and 7.25 dB at 7/8. The points come from the 40-burst run below and
from the model alone (``simulate`` in ``bdm_model.py`` with k' = 64, 100 to 200 bursts a point),
and each pair leaves room for the block and the model to differ. At rate 1/2 the 40-burst crossing
of 2.16 dB is too low. The model alone fails 5 to 7 % of the bursts from 2.5 to 3.0 dB and 1 % at
3.5 dB, and in ``make run-per-0_12 BUILD=small SEED=11 PER_BURSTS=200`` the block fails 4 of 200
bursts and the model 7.

That point took 695 s of CPU time for the simulation and 13 s for the model. A point's time
depends on its slowest channel, because the 200 bursts are spread evenly over channels whose
symbol rates are drawn per point, and the higher inner rates have shorter payloads. The ten points
should take about 40 minutes with ``PER_JOBS=3`` on an idle machine.

On the released RTL ``make per-bracket BUILD=small SEED=11`` and one more point at 5.0 dB for
rate 1/2 (``make run-per-0_20 BUILD=small SEED=11 PER_BURSTS=200``, then ``per.py per`` on all
eleven folders) gave the table below. Every inner rate meets the target, the largest difference
being 0.23 dB at rate 2/3 with the block the better. On revision 7a70d8a rate 1/2 had missed it by
0.03 dB, 3.48 dB against 4.01, on 3 and 2 block failures against 7 and 3 at 3 and 4 dB. Near the
crossing both fail only a few bursts, so the logistic fit moves by tenths of a dB with one burst.
The run took 44 minutes with ``PER_JOBS=2`` and the extra point 10 minutes, on a machine shared
with synthesis, a layout and other simulations.

.. list-table::
   :header-rows: 1

   * - Inner rate
     - Points, bursts each
     - Block fails
     - Receiver fails
     - Block, 1 % crossing
     - Receiver, 1 % crossing
     - Difference
   * - 1/2
     - 3.0, 4.0, 5.0 dB, 200
     - 4, 2, 0
     - 5, 2, 0
     - 3.62 dB
     - 3.71 dB
     - -0.09 dB
   * - 2/3
     - 3.5, 4.5 dB, 200
     - 19, 1
     - 21, 2
     - 4.28 dB
     - 4.52 dB
     - -0.23 dB
   * - 3/4
     - 4.5, 5.5 dB, 200
     - 12, 0
     - 14, 0
     - 4.65 dB
     - 4.59 dB
     - +0.06 dB
   * - 5/6
     - 5.5, 6.75 dB, 200
     - 19, 0
     - 17, 0
     - 5.60 dB
     - 5.61 dB
     - -0.01 dB
   * - 7/8
     - 6.0, 7.25 dB, 200
     - 24, 0
     - 18, 0
     - 6.21 dB
     - 6.08 dB
     - +0.13 dB

``make per BUILD=small SEED=11 PER_BURSTS=40`` on an earlier revision, before the early UW miss
and the lock activity gate, with the preamble frequency estimate and the UW residual angle, met
the target at every inner rate. With 40 bursts per
point the crossings carry about 0.2 dB of their own scatter.

.. list-table::
   :header-rows: 1

   * - Inner rate
     - Block, 1 % crossing
     - Model, 1 % crossing
     - Difference
   * - 1/2
     - 2.16 dB
     - 2.16 dB
     - +0.00 dB
   * - 2/3
     - 4.07 dB
     - 3.88 dB
     - +0.19 dB
   * - 3/4
     - 4.87 dB
     - 4.91 dB
     - -0.04 dB
   * - 5/6
     - 6.44 dB
     - 6.40 dB
     - +0.04 dB
   * - 7/8
     - 6.88 dB
     - 6.85 dB
     - +0.03 dB

The failures are ``rs_fail`` on both sides where the decoders limit, and the block no longer
shows a floor of ``hdr_fail`` above it. The earlier run below is kept for comparison.

The run below, ``make per BUILD=small SEED=11 PER_BURSTS=80 PER_JOBS=2``, took 55 minutes with
two simulations at once and fails the target. It was taken on the RTL before the preamble frequency
estimate and the UW residual angle, whose absence caused the floor described below, and has not
been repeated since.

.. list-table::
   :header-rows: 1

   * - Inner rate
     - Block, 1 % crossing
     - Model, 1 % crossing
     - Difference
   * - 1/2
     - above 6.0 dB
     - 3.31 dB
     - more than 2.7 dB
   * - 2/3
     - above 5.0 dB
     - 4.05 dB
     - more than 0.9 dB
   * - 3/4
     - above 6.0 dB
     - 4.92 dB
     - more than 1.1 dB
   * - 5/6
     - 6.48 dB
     - 6.30 dB
     - +0.18 dB
   * - 7/8
     - 6.96 dB
     - 6.68 dB
     - +0.28 dB

Where the decoders limit the error rate both receivers fail about as many bursts, mostly with
``rs_fail``. For example rate 5/6 at 5 dB failed 34 of 80 bursts in the block and 32 in the
model, and rate 2/3 at 3 dB failed 29 and 31. Above that region the block keeps a floor that the
model does not have. From 4 to 6 dB the block failed 1 to 6 bursts of 80 at rates 1/2 to 3/4,
nearly all as ``hdr_fail`` after a UW was found or as a missed UW (no report), while the model
failed none at rate 1/2 from 4 dB, one at rate 2/3 at 4 dB and none at rate 3/4 from 5 dB. This
is the carrier problem listed in the known issues.

To place the block's crossings we added two points per rate (``make run-per-0_28`` and so on, 80
bursts each, seed 11). The block failed one burst of 80 at rate 1/2 and 7 dB, at rate 2/3 and
6 dB and at rate 3/4 and 8 dB, each as ``hdr_fail``, and none at rate 1/2 and 8 dB, rate 2/3 and
7 dB and rate 3/4 and 7 dB. The model failed none of them. Over the extended
grid the fits give 6.55, 5.09 and 5.48 dB for the block, 3.24, 1.04 and 0.56 dB above the model.
A floor of one failure in 80 up to 8 dB is no logistic tail, so these crossings are only a guide.

Block tests
-----------

Two small benches in ``dv/unit`` drive a single demodulator block, because the unit test of the
demodulator never reaches the corners they check. Both run in ``make test``.

.. list-table::
   :header-rows: 1

   * - Bench
     - Stimulus
     - Checks
   * - ``cordic``
     - ``sw_cordic`` with 20,036 interpolants up to 4,900 LSB at random phases, with random gaps,
       after 36 directed axis and quadrant-boundary cases
     - each output within 2 LSB plus 1.7e-4 of the magnitude of the exact rotation times the
       gain of 14 iterations (NumPy), mean error of each rail within 0.1 LSB, order and count
   * - ``timing_loop``
     - ``sw_timing_loop`` with 4,000 integrator values over the whole 24-bit range and a zero
       early-late error, one in eight before the UW, and one in eight with a saturating error
       that pushes an integrator beyond 3/8 sample further out, then streams of a full-scale
       error at each end of the integrator's range and back
     - tau moves by the integrator (2\ :sup:`-24` sample per symbol) within 2\ :sup:`-16`
       sample with the integrator unchanged, by nothing before the UW, and by exactly half a
       sample with the saturating error. In the streams the integrator stops at its limit and
       comes back when the error reverses, symbol by symbol against the bench's reference

Rounding to nearest leaves the CORDIC without bias, so the 0.1 LSB limit catches an output that
is rounded down, which moves every result by half an LSB and passes every other tolerance.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
   * - Every status, every rotation, every inner rate and RS code, I from 1 to ``MaxDepth``
     - scoreboard counts in the test summary
   * - Output backpressure, a partial last ``tkeep``, a report without payload beats
     - ``tb_protocol_chk``
   * - A sample and a register access in the first cycle after reset
     - ``reset``, ``reset_traffic``
   * - A sample, a write and a read offered while ``rst_ni`` is low
     - ``tb_protocol_chk``
   * - A PPS edge inside a burst
     - ``pps``, ``firmware``

Coverage
--------

Every simulation of ``make test`` is built with Verilator's line and user coverage, and each unit
and top-level test leaves a ``coverage.dat`` in its folder under ``build/<build>``. ``make coverage
BUILD=small`` (or ``BUILD=large``) reports from that data. It first reruns the units and top-level
tests whose data is missing or older than a source of their simulation, so right after ``make
test`` it only merges and reports, and on a fresh tree it runs every test itself.
``dv/coverage/report.py`` merges the databases with ``verilator_coverage`` and prints the
figures per unit, a unit being a folder under ``rtl/``. The bound checkers in ``rtl/chk`` and the
testbench are not counted. The ASAP7 macros are not simulated, so the RAM wrappers are measured
with their flop arrays.

A line or branch is covered when any instance took it in any test, so the unit tests and the
top-level tests add up. Lines are the statements Verilator marks. Branches are both arms of every
``if`` and ``?:`` (an implicit ``else`` included), every ``case`` item and every ``else if`` arm.
The target fails unless every unit reaches 90 % of its lines and 90 % of its branches, every cover
property is hit, every cover point of the test plan is seen and every test passes, and it names
whatever fell short. The run also leaves the annotated sources in ``annotated/``, the uncovered
line ranges, largest first, in ``uncovered.txt`` and the excluded points in ``excluded.txt``.

The test plan's cover points are read as follows. Status, rotation, inner rate and RS code come
from the scoreboard's line for each report of a passing top-level test, and so does the
interleave depth, taken from ``ok`` and ``rs_fail`` reports only. The cover properties of
``tb_protocol_chk`` and of the bound checkers are read from the coverage database. The points
after reset and the PPS edge inside a burst count as seen when ``reset`` and ``pps`` pass.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions`` holds one pattern per line with its reason. A pattern names the files
and a regular expression that must match the point's source text or the header of the function
around it.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Points
     - Reason
   * - Arms that end in ``return``
     - 28
     - Verilator 5.052 increments an arm's counter after its statements, so an arm that returns
       never counts, even when it is taken. These arms are unmeasured rather than covered. They
       are the gear select, the gain shift and the frequency saturation of ``sw_carrier_loop``,
       the output saturation of ``sw_cordic`` and ``sw_uw_correlator``, and the rate decodes
       ``puncture_period`` and ``job_symbols`` of ``sw_vit_pkg``.
   * - ``crc_masks`` and ``crc_of_init`` in ``sw_fsync_header``
     - 6
     - They only compute localparams during elaboration.
   * - ``default`` of the post-processing state of ``sw_acq_peak``
     - 1
     - The six unused encodings of a reset state register that is only assigned named states.
   * - ``default`` of the formatter state of ``sw_report_formatter``
     - 1
     - All eight encodings are named states.

Results
~~~~~~~

The small build's figures come from ``make coverage BUILD=small SEED=11`` right after ``make
test`` in the CI run described below, with every unit and top-level test passing, every cover
property hit, every unit above 90 % and the target passed. The large build's figures are from an
earlier ``make coverage BUILD=large SEED=11``, which still reran every test with coverage. It met
90 % in every unit but failed on one test plan cover point, because no report at interleave depth
5 came out of the tests at this seed when depths 3 to 7 came only from the random draws of
``codes`` and ``multichannel``. ``codes`` now steps through every depth, and ``make top-codes
BUILD=large SEED=11`` reports depths 1 to 8, but the large coverage run has not been repeated.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines, small
     - Branches, small
     - Lines, large
     - Branches, large
   * - ``ingest``
     - 294 / 294 (100.0 %)
     - 91 / 91 (100.0 %)
     - 294 / 294 (100.0 %)
     - 91 / 91 (100.0 %)
   * - ``acq``
     - 493 / 499 (98.8 %)
     - 167 / 169 (98.8 %)
     - 497 / 503 (98.8 %)
     - 167 / 169 (98.8 %)
   * - ``demod``
     - 538 / 540 (99.6 %)
     - 153 / 155 (98.7 %)
     - 540 / 544 (99.3 %)
     - 152 / 155 (98.1 %)
   * - ``fsync``
     - 608 / 610 (99.7 %)
     - 201 / 202 (99.5 %)
     - 613 / 615 (99.7 %)
     - 201 / 202 (99.5 %)
   * - ``vit``
     - 539 / 539 (100.0 %)
     - 225 / 226 (99.6 %)
     - 600 / 600 (100.0 %)
     - 290 / 292 (99.3 %)
   * - ``rs``
     - 407 / 407 (100.0 %)
     - 162 / 162 (100.0 %)
     - 407 / 407 (100.0 %)
     - 162 / 162 (100.0 %)
   * - ``ctrl``
     - 503 / 516 (97.5 %)
     - 209 / 221 (94.6 %)
     - 503 / 516 (97.5 %)
     - 210 / 221 (95.0 %)
   * - ``common``
     - 59 / 59 (100.0 %)
     - 31 / 31 (100.0 %)
     - 52 / 52 (100.0 %)
     - 29 / 29 (100.0 %)
   * - Total
     - 3441 / 3464 (99.3 %)
     - 1239 / 1257 (98.6 %)
     - 3506 / 3531 (99.3 %)
     - 1302 / 1321 (98.6 %)

The large build has more ``vit`` lines because some of its generate branches depend on the channel
count. The large run took 38 minutes on the shared eight-core machine.

These are the regions no test reaches yet on either build, largest first. Each wants a test rather
than an exclusion.

- A disable request or a ring overflow that arrives while the channel waits for its FFT result
  (``sw_acq``). The planned disable test at random points covers it.
- A register read of the window registers, ``CH_SYM_RATE`` and ``IRQ_ENABLE``, a write of
  ``IRQ_ENABLE`` and the clear of ``IRQ_STATUS`` (``sw_window_regs``, ``sw_channel_regs``,
  ``sw_axil_regs``). No test enables or clears the interrupt.
- The negative step clamp of the timing loop (``sw_timing_loop``) in the run above. The
  ``timing_loop`` bench now reaches both clamps, as its own coverage data from
  ``make unit-timing_loop`` shows.
- A sample with a channel number past the last channel (``STRAY_COUNT`` in ``sw_counters``).
- Lock loss or a flush on the final symbol of a burst (``sw_frame_sync``).

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line faults, which are bugs planted to test the
tests and are never applied to the design itself. ``dv/mutants/draw.py`` drew their lines once with
``shuf`` across the units, half in control logic, and took each fault from a fixed list of
operators. Each row names the file, the line, the old and new text and the test that must catch
the fault. ``make mutants`` runs ``dv/mutants/run.sh``, which applies every fault to its own copy
of the tree and runs the row's test there (``MUTANT_JOBS`` copies at a time, ``MUTANT_IDS`` to run
some rows only). The line number is a hint, because the RTL keeps moving, so the runner looks the
old text up again when the line no longer matches.

A fault is killed when its test fails, by a check, an assertion or the testbench's cycle
watchdog. A build error or a wall-clock time-out is no kill. A row leaves the table only when it no
longer builds or its line is gone, and a later draw only adds rows. The target fails on any fault
that is not killed, apart from waived rows.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - Killed
     - 29
   * - Waived
     - 1 (M03, an extra loop iteration that only writes past the end of an array)

Seven faults first survived their tests, and each got a test of its own. The two reset values are
caught by assertions in the bound checkers, because a stage that leaves reset holding a valid
entry is a fault even when no output shows it.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Killed by
   * - M09
     - first stage of the peak search valid out of reset
     - ``unit-acq``, assertion ``stage_from_input`` in ``sw_acq_peak_chk``
   * - M11
     - ``CANCEL`` leaves the active window valid
     - ``top-window_close``
   * - M13
     - ACS soft capture armed out of reset
     - ``unit-vit``, assertion ``capture_after_read`` in ``sw_vit_acs_chk``
   * - M19
     - timing correction cut to 1/8 sample per symbol
     - ``unit-timing_loop``
   * - M21
     - coarse frequency cut to 0.25 cycle per symbol in the frequency report
     - ``unit-fsync``, two bursts at a coarse frequency of plus and minus 32.4 bins
   * - M27
     - mean of the plain Es/N0 moments scaled to zero, so that the equalized set alone reads
     - ``unit-demod``, the mean Es/N0 over the header against the floating-point estimator
   * - M28
     - CORDIC output rounded down
     - ``unit-cordic``, the bias check

The widest ``ACQ_RANGE`` is 32 bins, and the parabola can move the estimate up to half a bin
further out, so frame sync must handle coarse frequencies up to 32.5/128 of the symbol rate.

Known issues
------------

A top-level test that fails on the current design stays in ``make test`` and goes to
``dv/tests/known_issues.txt`` with the errors it is expected to give. Every error line of the
testbench carries a key that names the check and the burst or channel it failed on, in brackets
after the cycle:

.. code-block:: text

   ERROR @624135 [esn0 burst 18]: burst 18: Es/N0 12.00 dB, sent 10.00 dB

.. list-table::
   :header-rows: 1

   * - Key
     - Error
   * - ``status``, ``header``, ``payload``, ``corrected``, ``rotation``, ``bits``, ``order``,
       ``toa``, ``frequency``, ``esn0`` or ``latency``, then ``burst <id>``
     - A scoreboard check of one report against the reference model
   * - ``lost burst <id>``
     - A burst without a report
   * - ``placement case <n>``
     - A noise-free case of ``coarse_window`` or ``uw_block_miss`` whose samples do not give the
       placement of its file
   * - ``uw_miss case <n>``, ``uw_miss ch <n>``
     - A UW miss in ``uw_block_miss`` where the first detection held the preamble
   * - ``placement burst <id>``
     - A late burst of ``uw_block_miss`` whose UW does not start on the tracked symbol planned
   * - ``placement fixed case <n>``, ``samples fixed case <n>``
     - A fixed late case of ``uw_block_miss`` whose threshold or samples differ from its file
   * - ``uw_miss fixed case <n>``
     - A UW miss on a fixed late case of ``uw_block_miss``
   * - ``spurious``
     - Reports of ``uw_block_miss`` that match no late burst
   * - ``unexpected ch <n>``
     - A report that matches no burst
   * - ``chain ch <n> pair <k>``, or ``chain`` and the run's name in ``holdoff_payload``
     - The chain check of a pair of a failed and a good burst
   * - The comparison and the field (``burst after hdr_fail, against alone: TOA``)
     - Two reports of one burst that should agree
   * - ``outcome burst <id>``
     - A burst at 10 dB or noise-free that did not decode in a PER test

An error line without a key in brackets, such as a register count, is keyed by its whole message.
A reason on the ``FAIL`` line other than the error count (``report count``) is a key too, and so is
a simulator ``%Error`` line. The testbench prints only the first 20 errors, and any beyond them
count as errors that no list names.

Each line of the list holds one issue: the test, the keys of the errors that the issue gives in
brackets, and the reason. A key is listed as often as it occurs, and a test may have several
lines. ``make top`` hands every test's ``sim.log`` to ``dv/verdict.py`` after the runs. A test that
is not listed must pass. A listed test must fail with exactly its listed keys and then prints
``KNOWN ISSUE <test>: waived`` and the keys. Any other error fails ``make test``, and so do a
listed error that no longer occurs and a log without a verdict. A listed test that passes fails
too, with ``passes, so its keys must leave the known-issue list``. We made that strict because a
test that passed as a known issue would guard nothing, so the change that fixes or moves an
issue also corrects its line. For example, ``chain_runs_end`` lists ``[lost burst 7] [lost burst 9]
[lost burst 13]``. A fourth lost burst adds a key that is not listed, and a fix that brings back
burst 9 leaves ``lost burst 9`` unseen. Both fail ``make test`` until the line is corrected.

The model comparison and the RS cross-check take the listed tests like any other. A listed test's
model comparison must pass unless its line names the bursts on which the block and the
floating-point receiver disagree (``[model burst 7]``), and the comparison must then fail on
exactly those bursts, by the same rule. Every codeword of a listed test goes to the RS
cross-check.

Continuous integration
----------------------

``.ci/run`` installs what is missing, puts numpy, galois and reedsolo in a virtual environment and
runs the steps below on a clean clone. It passes with an empty ``HOME``. Each step prints its
verdict and its own time, and the run fails at the end if any step failed.

The steps run in three lanes at once, because ``make test`` alone leaves cores idle while it
builds and while its last tests finish. The first lane runs ``make test`` and then ``make
coverage``, which only merges and reports the tests' data. The second runs lint and elab on both
builds and then ``make formal``, all of them single-threaded and much shorter than the tests. The
third runs ``make mutants`` with ``MUTANT_JOBS=8`` at the lowest priority (``nice -n 19``), so the
mutant copies take only the cores the tests leave idle and then the whole machine once the tests
end. A copy may wait for a core until the tests end, so the lane raises the mutants' time-out to
45 minutes. The runner starts one row of each test first and the top-level rows last, so that later
copies find their testbench's objects in the compiler cache, filled by make test or by an earlier
copy. The second and third lanes write to ``build/ci/checks.log`` and ``build/ci/mutants.log``,
which are printed when the run ends.

The times below come from ``.ci/run`` on a clean clone of the final RTL and tests with an empty
``HOME``, on the shared eight-core machine while synthesis of both builds, the full chain sweep and
other simulations ran beside it. The lanes ran side by side, so the steps overlap and the whole run
is the longest lane. Under that load the run took 34 min 40 s. It has not been timed on an idle
machine.

.. list-table::
   :header-rows: 1

   * - Step
     - Time
   * - ``make lint BUILD=small``
     - 133 s
   * - ``make lint BUILD=large``
     - 65 s
   * - ``make elab BUILD=small``
     - 56 s
   * - ``make elab BUILD=large``
     - 102 s
   * - ``make formal``
     - 168 s
   * - ``make test BUILD=small SEED=11``
     - 1,535 s
   * - ``make coverage BUILD=small SEED=11``
     - 3 s
   * - ``make mutants``, at the lowest priority
     - 2,057 s
   * - Whole run
     - 2,080 s

Every step passed, with 29 faults killed and M03 waived. The mutant lane ended last, because its
copies waited for cores until the tests ended.

Testbench checks
----------------

``make tbcheck`` runs the testbench's transmitter, RS coder and channelizer without the RTL and
compares them with the NumPy model (``dv/model/check_tb.py``). Burst symbols must agree bit for
bit, noise-free samples within 1 LSB, and the measured noise correlation at lags 0 to 4 samples
within 0.04 of the raised cosine, for the default channel and for the carrier ahead of the matched
filter (``render`` with ``before_filter`` in ``bdm_model.py``). Every codeword the testbench encodes in any test, and 400
random decodes with up to t + 3 errors, are checked against ``reedsolo`` and ``galois``
(``dv/model/check_rs.py``).

Floating-point model
--------------------

``dv/model/bdm_model.py`` holds the transmitter, the channelizer, the channel codes and the TOA
bound. ``dv/model/bdm_receiver.py`` is a receiver for one channel written from the design pages.
It takes a stretch of 12-bit samples and goes through the same steps as the block:

- energy detection on groups of four samples and the detection point D, with the detector
  running on through every FFT window, the next link taken at once after a failed peak test or a
  failed burst of unknown length, even past the close of a scheduled window, and otherwise D held
  inside the window,
- the 128-point FFT of the preamble sums, the peak within ``ACQ_RANGE``, the parabola and the
  peak test, which an FFT frame with no power fails,
- cubic Farrow interpolation at tau - 1 to tau + 3 and the carrier NCO, with the quadrant, phase,
  pull-in and settle gears, the data score that skips updates and starts the hold early when a
  late detection runs into the UW, the hold from symbol 96 and the preamble frequency estimate on
  short and then long blocks at its own phase, unwrapped from block to block, with the early
  frequency for the loop on symbol 49 and the load at symbol 97 when a block passes its magnitude
  test,
- the UW search on four timing phases with the 6-bit window, the in-phase metrics for the
  candidate and its confirmation, the parabola through the complex metrics with its bias table,
  the rotation and the residual angle,
- the UW search limit at tracked symbol 312 (448 symbols after D) and the early UW miss after
  six data blocks in a row,
- the preamble reference beside the loop and the rotation reported against it for a burst
  without the load (``PreambleReference``, switched off by ``ROTATION_FROM_REFERENCE``),
- the TOA, the timing preset and the phase turn, then the entry and recover gears on the
  transition detector (with the wider frequency gain and longer recover gear for a burst without
  the load), the track gear and the early-late timing loop,
- the lock detector, whose surplus moves only while the decision activity of the earlier symbols
  is at its gate, the Es/N0 estimator with its plain and equalized moments, the header with its
  CRC and field checks, 4-bit soft decisions, the depunctured soft Viterbi decoder (vectorized
  over the 64 states) and ``reedsolo``.

Everything is computed in double precision. We keep the block's normalization of the loop errors
by the leading one of the amplitude (with the CORDIC gain), because it sets the loop gains, but
not its word widths, CORDIC iterations or log and reciprocal tables. The Es/N0 estimator's seed
and loss tables are the block's own, and its seeds are not rounded to the taps' LSB. Where the
design pages leave a detail open we chose as follows, so a mismatch with the block should be
looked for here first:

- The first symbol after the UW has no decision before it, so the lock detector's activity
  counts no change on it, and a value of exactly zero counts as a positive decision.
- The 6-bit window puts the symbol amplitude at 15 steps, so the UW threshold is 960.
- Block B passes when the magnitude of its mean is at least 3/4 of the amplitude over the square
  root of 2, the value of a clean preamble block without the CORDIC gain.
- A test that dumps the sample where the block's search began gets its groups of four aligned to
  that sample, as the block takes them. Otherwise the groups start at the first dumped sample.
- After ``hdr_fail`` or a truncation in the header, search resumes at the sample where the next
  symbol would have been fetched, as after a UW miss.
- A set of Es/N0 moments whose noise moment is zero or less reads 40 dB, which the other set's
  reading replaces only when it is higher, and the filter loss is added only to a reading that
  comes from a ratio.

On noise-free preambles at zero and 0.05 cycle per symbol the model loads a frequency within
5e-6 cycle per symbol of the truth for every starting phase. With block A on symbols 0 to 31, as
an earlier version of the design had it, the error reached 4.8e-4 cycle per symbol after a
quadrant turn of three quarters, because symbol 0 is measured before the turn.

Early UW miss on real bursts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A link that passes its peak test on a run of 0x00 or 0xFF bytes inside a failed payload tracks
data with no UW in it. The early UW miss (Interface, Tracking) ends such a search after six data
blocks of soft-decision sums, or after two data blocks and then three blocks that are not (two
when one of them is a carrier block), so the chain of links goes on before the next preamble. It
must never end the search of a real burst at the lowest Es/N0 of the PER runs, rate 1/2 at 2 dB
(point ``0_8``), and neither must the second early end. In the floating-point receiver the sums
are kept by ``DataBlocks``, which also starts its count of data blocks again when the loop takes
the early frequency, and the rule is switched off by ``EARLY_UW_MISS``.

``dv/model/early_end.py`` draws bursts as the ``per`` test does (k' = 64, RS(255,223), I = 1,
random carrier offset within 0.125 of the symbol rate, phase, timing, UW select, lead of 16 to 64
and guard of 8 to 32 symbols, and one threshold for every 12 bursts midway between their noise
and preamble powers). It runs the receiver on each burst and counts every UW miss and how it
ended. ``--no-early-miss`` turns the rule off, and ``--trace`` with a burst's seed prints its
searches block by block, with the decisions, the sums and where the UW lies. The table comes from
these runs and the same ones with ``--no-early-miss``, at the lowest point of each inner rate in
``PER_POINTS`` and at 2 dB with two more seeds::

   cd dv/model
   python3 early_end.py --bursts 2000 --esn0 2 --seed 11
   python3 early_end.py --bursts 2000 --esn0 2 --seed 12
   python3 early_end.py --bursts 2000 --esn0 2 --seed 13
   python3 early_end.py --bursts 1000 --esn0 4 --seed 11
   python3 early_end.py --bursts 1000 --rate 1 --esn0 2.5 --seed 11
   python3 early_end.py --bursts 1000 --rate 2 --esn0 3.5 --seed 11
   python3 early_end.py --bursts 1000 --rate 3 --esn0 4.5 --seed 11
   python3 early_end.py --bursts 1000 --rate 4 --esn0 5.5 --seed 11

.. list-table::
   :header-rows: 1

   * - Rate, Es/N0, seed, bursts
     - Searches ended early
     - Of those, searches of a real burst
     - Bursts without a report
     - Bursts not ``ok``, rule on and off
   * - 1/2, 2 dB, 11, 2,000
     - 0
     - 0
     - 0
     - 357 and 357
   * - 1/2, 2 dB, 12, 2,000
     - 1
     - 0
     - 0
     - 374 and 374
   * - 1/2, 2 dB, 13, 2,000
     - 1
     - 0
     - 0
     - 373 and 373
   * - 1/2, 4 dB, 11, 1,000
     - 0
     - 0
     - 0
     - 8 and 8
   * - 2/3, 2.5 dB, 11, 1,000
     - 0
     - 0
     - 0
     - 817 and 817
   * - 3/4, 3.5 dB, 11, 1,000
     - 0
     - 0
     - 0
     - 762 and 762
   * - 5/6, 4.5 dB, 11, 1,000
     - 0
     - 0
     - 0
     - 795 and 795
   * - 7/8, 5.5 dB, 11, 1,000
     - 0
     - 0
     - 0
     - 524 and 524

The table was taken with both early ends and the hold of the Interface, on the floating-point
receiver of the released RTL. Neither early end ended a search of a real burst. The two searches it did end were links taken on the
payload of a burst that had failed its header (seeds 7092873905499318466 and
5178660221188328631), and without the rule both ran to the limit at symbol 312, so the rule did
what it is for. On a real burst the preamble blocks stay far from data whatever phase the loop
holds them at. For example, in the search of the first of those bursts the six preamble blocks
give \|S\ :sub:`I`\| + \|S\ :sub:`Q`\| of 113, 130, 94, 105, 103 and 60 against M of 129, 144, 112,
133, 119 and 92, and only the three blocks of the UW read as data.

On the block, ``make run-per-0_8 BUILD=small SEED=11 PER_BURSTS=200`` (rate 1/2 at 2 dB, the
lowest point of ``make per``) counted no UW miss on any channel (``CH_UW_MISS`` 0), so the early
miss ended no search there. The block failed 33 of the 200 bursts and the receiver 32, and
``per.py counts`` on the run passes.

Two earlier forms of the rule failed this condition and were not kept. One ended the search once
the carrier loop's data score had stayed at 8 or more for 96 symbols. It ended 285 of the 2,000
searches at 2 dB, because a loop locked a quadrant off keeps the score up on the preamble itself.
The other counted hard-decision changes, 12 or more in a block of 16 symbols. It ended 11 of the
2,000 at 2 dB and 3 of 1,000 at 2.5 dB and rate 2/3, because a carrier held near 45 degrees off the
preamble point makes one rail change on about every second symbol.

UW rotation of late detections
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The report's r must give the rotation of the UW against the preamble's carrier (Interface,
Reports), also for a burst detected too late for the preamble estimate. ``dv/model/late_rotation.py``
draws single bursts with the UW and what follows turned by a random r, a random UW select, carrier
offset within 0.12 of the symbol rate, phase and timing, and a window that opens a random number
of symbols into the preamble. It counts the reports whose rotation is not the one sent.
``--peak-rotation`` reports the rotation of the UW peak instead, as frame sync did before the
preamble reference. The table comes from these runs, each also with ``--peak-rotation``::

   cd dv/model
   python3 late_rotation.py
   python3 late_rotation.py --esn0 10
   python3 late_rotation.py --esn0 6
   python3 late_rotation.py --esn0 4
   python3 late_rotation.py --esn0 6 --first 25 --last 104
   python3 late_rotation.py --esn0 4 --first 25 --last 104
   python3 late_rotation.py --esn0 6 --first -60 --last 24
   python3 late_rotation.py --esn0 4 --first -60 --last 24

.. list-table::
   :header-rows: 1

   * - Es/N0, windows into the preamble, 1,000 bursts each
     - Another rotation than sent, peak rotation
     - Another rotation than sent, against the reference
   * - noise-free, 105 to 119 symbols
     - 58
     - 0
   * - 10 dB, 105 to 119 symbols
     - 84
     - 1
   * - 6 dB, 105 to 119 symbols
     - 123
     - 10
   * - 4 dB, 105 to 119 symbols
     - 159
     - 28
   * - 6 dB, 25 to 104 symbols
     - 25
     - 0
   * - 4 dB, 25 to 104 symbols
     - 105
     - 14
   * - 6 dB, -60 to 24 symbols (preamble estimate loaded)
     - 1
     - 0
   * - 4 dB, -60 to 24 symbols (preamble estimate loaded)
     - 8
     - 2

The runs were taken on 13be717 with seed 11. Every burst gave a report. With the window 105 to
119 symbols in, only 1 to 15 preamble symbols are tracked before the UW, and at 4 dB a single
symbol's phase has a standard deviation of about 26 degrees, so a share of these misses cannot be
avoided by any reference taken from them.

``bdm_model.py --mcrb`` prints the TOA bound, ``--toa`` the model's own TOA spread, and
``--per RATE`` sweeps the packet error rate of the model alone.
