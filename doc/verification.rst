Verification
============

The top-level testbench drives ``sw_bdm_top`` through its pins only. It is a set of plain
SystemVerilog classes in ``dv/tb``: a burst transaction, a transmitter, a channelizer model, a
sample driver, an AXI4-Lite bus functional model with the firmware calls, a report monitor, a
reference model and a scoreboard. Everything it expects comes from the specification (the Burst
format and Interface pages), never from the RTL. A NumPy model in ``dv/model`` checks the
testbench's own transmitter and channelizer and gives the floating-point reference for the
accuracy and error-rate targets.

``make test BUILD=small SEED=11`` runs the unit tests, the testbench model check, every test named
in ``dv/tests/top_tests.txt`` and finally the RS cross-check. ``BUILD=large`` runs the same tests on
the large build. A test passes only when its log has a line starting with ``PASS``. Any error, a
check that could not run, or the watchdog gives a line starting with ``FAIL`` and the reason.

Stimulus
--------

Each burst is randomized once. The fields and their ranges follow the Burst format page.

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

Every channel's samples are one stream of bursts with their lead and guard, and the noise level
of each stretch is that of its burst. The detection threshold written to ``CH_THRESHOLD`` lies
halfway between the largest noise power and the smallest preamble power of the channel's bursts.

The CI tests feed samples faster than real time. A channel gets one sample every 24 to 64 cycles
(about 2.2 to 6 Msym/s per channel against 512 ksym/s on air) unless the test says otherwise.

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
       bursts of one Es/N0 (test ``toa_rms``)
   * - Frequency
     - within 0.5 % of the symbol rate
   * - Es/N0
     - within 1.5 dB up to 20 dB, at least 18 dB above 20 dB and for noise-free bursts
   * - Report latency
     - first report beat within 23,000 cycles of the cycle the burst's last sample was accepted,
       on every burst of a test that holds ``m_axis_tready_i`` high
   * - Count and order
     - one report per burst in an open window, a channel's reports in burst order, no other report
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

The reference model decodes each sent codeword with its own bounded-distance RS decoder and the
acceptance rule of the specification, so it predicts ``rs_fail`` and the corrected counts. It
assumes an error-free inner decoder on noise-free bursts. On noisy bursts it expects ``ok``, which
holds at rate 1/2 from 6 dB and at every rate from 10 dB.

Tests
-----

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

The following tests are written and run by name (``make top-<name>``). They join
``top_tests.txt`` once they pass.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and extra checks
   * - ``codes``
     - every inner rate with both RS codes, noise-free, and one burst at I = ``MaxDepth``
   * - ``rs_errors``
     - byte errors injected before the inner code, up to t, exactly t and t + 1 to t + 4 per
       codeword, with ``rs_fail`` and uncorrected bytes predicted
   * - ``hdr_fail``
     - bad CRC, rate, k' and depth, each followed at minimum guard by a good burst
   * - ``rotation``
     - eight bursts whose UW, header and payload are turned by 0 to 3 quarter turns against the
       preamble. The reported rotation must equal the turn (counterclockwise, as multiplication
       by j)
   * - ``freq_edge``
     - offsets on both edges of ``ACQ_RANGE``
   * - ``truncated``
     - carrier dropped 400 symbols into the payload, then a good burst at minimum guard
   * - ``multichannel``
     - two bursts on every channel with random codes and 10 to 15 dB
   * - ``same_cycle``
     - every channel ends a burst in the same round of the input, each channel fed one sample
       every 9 ``NumChannels`` cycles so that the input runs at the peak load
   * - ``windows``
     - a burst before any window (no report), one in a scheduled window and one in the queued
       next window
   * - ``pps``
     - three PPS edges inside a burst, latches against the driver's counts at E + 1, ``PPS_COUNT``
   * - ``disable``
     - enable cleared past the header, a ``truncated`` report, idle, then a good burst
   * - ``toa_rms``
     - 24 short bursts each at 6 and 10 dB (``+bursts=N``), RMS against 1.5 times the bound
   * - ``full_load``
     - every channel at 512 ksym/s in real time (one sample per 280 or 281 cycles), three bursts
       each at minimum guard, ``CH_DROPPED`` must stay 0
   * - ``registers``
     - ``ID``, ``BUILD``, SLVERR on unmapped addresses, writes to read-only registers, then
       ``clean``

Still planned are the worst-case latency test (every channel
ending together at 64 ksym/s with I = 8), disables at random points including the FFT wait, a
``hdr_fail`` burst run alone and under load with a bit-identical report for the next burst, and
the packet error rate comparison against the NumPy model.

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
     - ``reset``
   * - A PPS edge inside a burst
     - ``pps``

Testbench checks
----------------

``make tbcheck`` runs the testbench's transmitter, RS coder and channelizer without the RTL and
compares them with the NumPy model (``dv/model/check_tb.py``). Burst symbols must agree bit for
bit, noise-free samples within 1 LSB, and the measured noise correlation at lags 0 to 4 samples
within 0.04 of the raised cosine. Every codeword the testbench encodes in any test, and 400
random decodes with up to t + 3 errors, are checked against ``reedsolo`` and ``galois``
(``dv/model/check_rs.py``).

Floating-point model
--------------------

``dv/model/bdm_model.py`` holds the transmitter, the channelizer and a receiver in floating point.
The receiver takes the coarse frequency from the same 128-point FFT over the preamble, finds the
UW by correlation at every sample with parabolic interpolation, tracks the carrier with a
decision-directed OQPSK loop, interpolates with cubic Lagrange weights, quantizes soft values to
4 bits and decodes with a soft Viterbi decoder and ``reedsolo``. It takes the header fields as
known and does not model energy detection or the timing loop. ``--mcrb`` prints the TOA bound,
``--toa`` the model's own TOA spread, and ``--per RATE`` sweeps the packet error rate.
