Demodulator
===========

The demodulator (``sw_demod``) does timing and carrier recovery for one symbol of one channel per
issue. The Farrow filter forms five interpolants a sample apart, the CORDIC derotates them by the
carrier NCO, and the back end runs the carrier loop, the timing loop, the lock detector, the Es/N0
moments and the soft quantizer. The result leaves as one symbol record for frame sync, exactly 38
cycles after the issue, whatever the channel and whatever else is in flight. The record's
pass-through fields (context, init, base count) wait in a four-deep flop FIFO meanwhile. Each
entry is held from cycle 8 to cycle 37 after its issue, so four entries are enough with issues 8
cycles apart. The common FIFO keeps its entries in a packed array, so synthesis builds it from
flops whatever its width (about 1,130 bits in the large build) and never treats it as a memory.
The Es/N0 reading leaves ``sw_esn0`` 12 cycles after the issue, after the entry has been written,
so it waits in a four-deep FIFO of its own and leaves with the entry.

The pipeline relies on two rules of the ingest: issues are at least 8 cycles apart, and a channel
has at most one symbol in flight. The first rule lets each front-end stage hold its result for a
whole symbol, so the five interpolants can leave the Farrow filter one per cycle and share one
filter and one CORDIC. The second rule means the context read at issue is always the latest.
Nothing in the datapath depends on other channels, so a channel's records are bit-identical
whether it runs alone or interleaved with others. The unit test checks exactly that.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``sw_demod``
     - Issue capture, first-symbol context, record FIFO, interpolant collector, record assembly
   * - ``sw_farrow``
     - Cubic Lagrange interpolator in Farrow form, powers of mu, interpolant sequencer
   * - ``sw_carrier_nco``
     - NCO phase at tau and at each interpolant
   * - ``sw_cordic``
     - Quarter-turn stage and 14 iterations, one per cycle
   * - ``sw_carrier_loop``, ``sw_timing_loop``
     - Detectors, normalization and loop filters
   * - ``sw_lock_detector``
     - Level and surplus averages after the UW
   * - ``sw_esn0_moments``, ``sw_esn0``
     - Moment averages and equalizer taps with their seeds, and the conversion to 0.25 dB steps
       with the filter loss and the preamble pooled in
   * - ``sw_esn0_preamble``
     - Data-aided sums over the tracked preamble and their stop test
   * - ``sw_soft_quantizer``
     - Amplitude estimate and 4-bit decisions
   * - ``sw_multiplier`` (common)
     - Signed by unsigned multiply over two registered stages
   * - ``sw_demod_interp_if``, ``sw_demod_rotated_if``, ``sw_demod_measure_if``
     - Interpolant stream into the CORDIC, derotated stream out of it, and the collected symbol

Timing
------

The symbol instant is tau = ``base_count`` + 2 + mu / 2\ :sup:`16` samples. Interpolant m sits at
tau + m - 1 and uses samples m to m + 3 of the issue, so ``interp[1]`` is I at tau and
``interp[3]`` is Q at tau + T/2. We compute 6 c\ :sub:`1`, 6 c\ :sub:`2` and 6 c\ :sub:`3` from the
samples with adds only, and mu/6, mu\ :sup:`2`/6 and mu\ :sup:`3`/6 once per symbol, so each
interpolant costs three multiplies per rail. The interpolants leave with two fraction bits.

The early-late error is sign(I(tau)) (I(tau+1) - I(tau-1)) + sign(Q(tau+2)) (Q(tau+3) - Q(tau+1)).
Both loops normalize their error by the leading one of the amplitude estimate, so the loop gain
varies by at most a factor of two over the 128 to 1024 LSB amplitude range. They read the estimate
in the symbol's context, which does not yet include the symbol itself. The floating-point
receiver must read it the same way, because over the first 64 symbols the estimate still moves,
and a symbol that took it across a power of two would halve or double its own step.

The timing loop runs only while ``ctx.fsync.uw_found`` is set, and its output moves the next tau
by at most half a sample per symbol. The integrator is 24 bits in 2\ :sup:`-24` sample per
symbol, which covers -0.5 to just under +0.5 sample per symbol (-2\ :sup:`23` to
2\ :sup:`23` - 1). It saturates at these limits instead of wrapping, because a wrapped integrator
would throw the step from one end of its range to the other and lose the track. It comes off the limit as soon as the error
reverses. Both right shifts of the loop filter, the integral gain and the step into mu, round to
nearest, the integral one with ties away from zero because the normalized error often has zero
low bits. A truncating shift would lose half an LSB on average every symbol, and where the
detector reads only noise nothing would pull that back. The step we propose is ``advance`` =
whole samples from ``base_count`` to the next tau minus 2, ``fetch_offset`` 0 and ``need`` 8, and
the next mu goes into the context. Before the UW the step is always 4 samples with mu unchanged.

A payload of 0x00 or 0xFF bytes codes to a constant carrier, on which the detector reads only
noise, so tau would walk on it by a distance that grows with the run length to the power 1.5.
After the UW the loop therefore holds on exactly the symbols on which the lock surplus holds,
those whose context carries a decision activity below the gate (Amplitude, lock and Es/N0). The
restart symbol at the UW always updates. A held symbol leaves the integrator as it is and takes
no proportional step, so tau moves at the held integrator alone, the rate that the modulated
symbols before the run left. The flag is registered with the early-late error from the same
context fields (``carrier.uw_seen`` and ``carrier.score.lock_activity``) that the lock detector
reads, and the floating-point receiver holds on the same symbols.

Carrier
-------

The NCO is 24 bits, one cycle being 2\ :sup:`24`, and ``ctx.carrier.phase`` is its top 16 bits. The
stored phase is the phase at the previous tau after the loop update. Each symbol adds exactly one
symbol of the total frequency (``coarse_freq`` + ``freq``), and the interpolants get a quarter of
it per sample away from tau. The first symbol of a burst starts from a cleared context and takes
no step, so the NCO is at zero at its tau and the first advance comes on symbol 1. The floating-point
receiver must start the same way, because the quadrant turn, and with it the whole pull-in, depends
on the phase at symbol 0. A tau move beyond the nominal 4 samples (the timing preset at the UW)
does not move the NCO, so frame sync turns the phase by that move at the loop frequency when it
presets the timing, as it does for the rotation.

The phase error is sign(I(tau)) Q(tau) - sign(Q(tau+2)) I(tau+2). On the preamble we use the known
symbols (I = Q = +1) instead of the decisions. That leaves one lock point instead of four and no
decision errors at 4 dB, and it widens the pull-in range fourfold. Since the amplitude varies by 8
to 1 and the starting phase is random, the loop runs in gears counted in tracked symbols.

A detection late in the preamble runs the loop into the UW before the hold at D + 928. On UW
chips the known symbols are wrong, so the preamble detector gives an error of random sign, the
phase wanders and the pull-in gear winds its integrator up. From symbol 16 on we therefore keep a
data score (``carrier.data_score``). A symbol with either decision away from the preamble point
adds 2 and any other symbol takes 1 off, with the score held between 0 and 15. The score drives
two rules until the UW is found:

* From symbol 16 on, a symbol updates the loop only when both its own decisions sit on the
  preamble point and the score in its context is 0. Any other symbol is treated as a hold symbol.
* A symbol whose context score is 8 or more sets ``carrier.data_seen``, and the loop holds from
  the next symbol until the UW is found.

The load on symbol 97 goes ahead under both rules when the last block is clean. On the preamble only
noise moves a decision (in about one symbol in nine at 4 dB), so the score stays near zero. From
that error rate we expect the first rule to skip about a third of the updates at 4 dB and well
under one percent at 10 dB. That slows the loop a little. The skipped symbols do not bias it,
because both rails are skipped alike and their noise terms cancel in the error. UW chips leave
the preamble point in three symbols out of four, so the loop stops at the first such chip and
holds for good within about 7 UW symbols. A false ``data_seen`` on the preamble only stops the
loop early. The preamble estimate is still loaded, because it does not rely on the loop having
settled.

.. list-table::
   :header-rows: 1

   * - Gear
     - Applies to
     - Phase gain
     - Frequency gain
   * - Quadrant
     - the first symbol
     - NCO turned by whole quarter cycles to the preamble point
     - none
   * - Phase
     - symbols 1 to 15
     - 2\ :sup:`6`
     - none
   * - Pull-in
     - symbols 16 to 47
     - 2\ :sup:`5`
     - 2\ :sup:`0`
   * - Settle
     - symbols 48 to 95
     - 2\ :sup:`4`
     - 2\ :sup:`-2`
   * - Hold
     - from symbol 96 (the first at or past D + 928 samples), or from the symbol after
       ``data_seen`` is set if that comes first, until the UW is found, and any earlier symbol
       from 16 on that the data score stops
     - none, the phase still advances
     - none, except the follow steps from symbol 337, or from 145 after an early start
       (Carrier follow)
   * - Load
     - symbol 97, inside the hold, when the last block is clean and the UW has not been found
     - phase set from the preamble estimate
     - frequency set from the preamble estimate
   * - Entry
     - the first 32 symbols after the UW, transition detector
     - 2\ :sup:`6`
     - none
   * - Recover
     - symbols 32 to 95 after the UW, or 32 to 191 without the load, transition detector, except
       a symbol whose context activity is below 30, which takes the track gear (After the UW)
     - 2\ :sup:`6`
     - 2\ :sup:`-2`, or 2\ :sup:`-1` without the load
   * - Track
     - the rest of the burst
     - 2\ :sup:`3`
     - 2\ :sup:`-3`

Gains multiply the normalized error, which lies between 2\ :sup:`12` and 2\ :sup:`13` times
sin(phase error) and is limited to 17 bits. The NCO then moves by the product in units of
2\ :sup:`-24` cycle. The timing loop uses 2\ :sup:`5` and 2\ :sup:`-6` in units of 2\ :sup:`-24`
sample. Its integrator is kept small because it only has to follow the symbol clock error of a
transmitter, and a wider one wandered by a tenth of a sample at 4 dB. The quadrant gear matters
because a DA loop started near half a cycle off hangs at the unstable point and winds its
integrator up meanwhile, and at 4 dB that often ends in a wrong quadrant at the UW.

Preamble frequency estimate
---------------------------

The loop alone does not settle its integrator within the 96 preamble symbols it gets, and the
frequency it holds at D + 928 can be a quarter of an FFT bin off. We therefore measure the frequency
over the preamble with a data-aided estimator and load it at the hold. The loop keeps running while
we measure, so the preamble point stays near 45 degrees for the level that frame sync takes, but
the estimate does not use its phase. It sums the point at tau against a phase of its own.

The estimate must also work when the loop cannot follow the carrier. A chain link whose FFT window
holds only part of the next preamble can leave the coarse frequency several bins off (up to 7.6
bins, see Detection after a failed burst on the Interface page). The phase gear then leaves the
point more than 45 degrees from the preamble point from about 1.4 bins noise-free, or less with
noise, the data score stops the loop, and the point turns freely at the remaining offset. A
16-symbol block then spans a large part of a turn and loses its magnitude, and neighbouring blocks
turn by more than half a cycle. So we first sum the preamble in short blocks, which unwrap a large
turn, and then sum the long blocks at the frequency the short ones give.

The estimate's phase E is kept in the context (``carrier.estimate_phase``, 24 bits). It starts at
zero with the NCO on symbol 0 and advances by ``coarse_freq`` every symbol, and from symbol 34 on
also by the early frequency f\ :sub:`e` below. On every symbol from 1 to 96 before the UW, the
CORDIC turns the Farrow filter's tau interpolant a second time, by E instead of the NCO phase, in
the slot after the block angle, and the result is added to the block sum. The loop's own steps
therefore never enter the sums. Symbols 1 to 32 are summed in eight short blocks of 4 symbols and
symbols 33 to 96 in four long blocks of 16. Symbol 0 stays out because it is measured before the
quadrant turn. Block j (0 to 11) has the angle a\ :sub:`j` against E, and its phase against an NCO
running at ``coarse_freq`` alone is P\ :sub:`j` = a\ :sub:`j` + f\ :sub:`e` c\ :sub:`j`, where
c\ :sub:`j` is the distance of the block's centre from symbol 33 (0 for the short blocks, 7.5 for
block 8 and 16 more for each next one).

We unwrap the block phases one step at a time. The step into block j is

  d\ :sub:`j` = wrap(a\ :sub:`j` - a\ :sub:`j-1`) + f\ :sub:`e` (c\ :sub:`j` - c\ :sub:`j-1`)

with the angle difference wrapped to half a cycle either way. The steps are right as long as the
point turns by less than half a cycle against E between neighbouring block centres. For the short
blocks, 4 symbols apart, that allows 1/8 cycle per symbol (16 bins), less a margin for noise. The
early sum adds the short steps with the weights 1, 2, 3, 4, 3, 2, 1, which equals
(P\ :sub:`4` + ... + P\ :sub:`7`) - (P\ :sub:`0` + ... + P\ :sub:`3`), and their centres are 16
symbols apart, so f\ :sub:`e` is the early sum over 64. On symbol 33 the context field
``carrier.early`` changes from the early sum (28 bits, 64 times the frequency up to 16 bins) to
f\ :sub:`e`. The long blocks are then summed within about 0.2 bin of the carrier at 4 dB, so their
steps and their magnitude no longer depend on the coarse error. The lag sum adds all eleven steps
with the weights 1 to 7, 8, 8, 8 and 4, which equals 4 (P\ :sub:`10` + P\ :sub:`11`) - (P\ :sub:`0` +
... + P\ :sub:`7`). The centres of the short blocks and of the two last blocks are 64 symbols
apart, so

  f = L / 512

in cycles per symbol, which takes only shifts, as do the weights (3 = 4 - 1, 5 = 4 + 1, 6 = 8 - 2,
7 = 8 - 1). The eight short blocks average like one 32-symbol block, so f has the noise of a
two-block estimate over symbols 1 to 32 and 65 to 96. L is kept in 31 bits, 512 times the frequency
up to 16 bins either way.

A carrier 2 bins or more off keeps turning the point through the preamble while the loop is
stopped, and the early UW miss reads six 16-symbol search blocks of such a point as data by
symbol 95, before the load. On symbol 49 the loop frequency is therefore set to f\ :sub:`e` when
f\ :sub:`e` is 2 bins or more from zero and block 8 passes the clean test below. The phase stays as
the loop left it, and E is not touched. Noise never sets f\ :sub:`e` 2 bins off a burst whose coarse
error is the FFT's 0.3 bin, and when UW chips fall into the short blocks of a late detection,
block 8 holds UW chips and fails the test, so such a burst keeps the loop frequency it had. The
record of symbol 49 carries the load to frame sync as ``early_load``, because the search blocks
read before it can be the turning preamble (Frame sync, Early UW miss).

The angles come from the CORDIC. On symbols 5, 9, ..., 33 and 49, 65, 81 and 97 the sum just
completed (shifted down to the interpolant width) enters the CORDIC as a sixth item after the five
interpolants, in vectoring mode. In that mode the quarter-turn stage picks the quarter from the
signs and each iteration turns towards the real axis, so the angle register ends at minus arg(S).
The item leaves one cycle after the fifth interpolant and is ready before the loop filter needs it,
and the seventh item, the tau interpolant turned by E, leaves a cycle later and is added to the sum
in the next stage, so the latency stays 38 cycles. Because the next issue can come before the
Farrow filter has finished, the sum and E wait in a two-entry request FIFO from issue to their
slots. The context keeps the last block's angle, the early sum or frequency and L between blocks.

The load happens three stages after the filter of symbol 97, which is still inside the 38 cycles.
The loop frequency is replaced by f, and the NCO phase is turned so the preamble point sits at 45
degrees at that tau. Against E the point at the centre of the two last blocks, 16.5 symbols before
symbol 97, is at a\ :sub:`10` + a / 2, where a is the wrapped angle step into block 11, and it turns
at f - f\ :sub:`e` from there. The NCO phase is therefore set to
E + a\ :sub:`10` + a / 2 + 16.5 (f - f\ :sub:`e`) - 1/8 cycle, with 16.5 f taken as 33/1024 of L.
From there the NCO runs at ``coarse_freq`` + f without correction until the UW. As an example, a
noise-free burst whose coarse estimate is 0.3 bin off (0.0023 cycle per symbol) leaves the load
with a frequency error below 1e-5 cycle per symbol and a phase error below 0.1 degree in the unit
test, and so does one tracked from 46 symbols into the preamble with the coarse estimate 7.6 bins
off.

One 16-symbol block sum has a phase standard deviation of 1/sqrt(2 x 16 x Es/N0). We budget at the
specification's lowest Es/N0 of 4 dB and at the edge of the acquisition range (0.125 of the symbol
rate), where the channelizer's matched filter loses 0.42 dB of signal. That gives 0.117 rad (6.7
degrees) per 16-symbol block and 0.234 rad per short block. The mean phase of the eight short
blocks and that of the two last blocks both have 0.083 rad, so f has a standard deviation of
sqrt(2) x 0.083 / (2 pi x 64) = 2.9e-4 cycle per symbol (0.037 bin), and f\ :sub:`e` one of about
0.21 bin. The unwrapping adds nothing as long as the steps are right. A short step tolerates half a
cycle less the turn of the offset over 4 symbols, which leaves 90 degrees at 8 bins, and its angle
difference has a standard deviation of 19 degrees at 4 dB. A long step turns only by the error of
f\ :sub:`e` over 16 symbols, 9.5 degrees at 4 dB, and has 9.5 degrees of noise. The constant preamble picks up no phase from the
cross-rail ISI that the offset causes, because the odd part of the offset pulse sums to zero over a
constant sequence.

After the load the NCO runs open, so the phase error t symbols past the centre of the two last
blocks is e\ :sub:`B` (1 + t/64) - e\ :sub:`A` t/64, with e\ :sub:`A` and e\ :sub:`B` the mean phase
errors of the two first and the two last blocks. The two terms share e\ :sub:`B`, so they must not
be added as independent errors. Its standard deviation is sqrt((1 + t/64)\ :sup:`2` +
(t/64)\ :sup:`2`) times that of e\ :sub:`B`, which is that of a 32-symbol block (0.0828 rad at 4
dB).

.. list-table::
   :header-rows: 1

   * - Point (detection at the preamble start)
     - t
     - Factor
     - Standard deviation
     - Three standard deviations
   * - Centre of the UW, which decides the rotation
     - 71
     - 2.38
     - 11.3 degrees
     - 34 degrees
   * - End of the UW
     - 103.5
     - 3.08
     - 14.6 degrees
     - 44 degrees

Later detection moves the UW closer to the last blocks and only shortens t. The UW correlation
decides the rotation correctly up to 45 degrees, which the centre of the UW exceeds with a
probability of 7e-5 at 4 dB. At the end of the UW the error is beyond 45 degrees in 2e-3 of the
bursts at 4 dB and in 1e-4 at 6 dB (3.8 degrees per 32 symbols, 11.6 degrees at the end of the UW).
The transition detector of the entry gear still pulls such an error in, because it holds up to 90
degrees.

The last block only lies on the preamble when detection comes at most 24 symbols after the preamble
start. Tracking starts 136 symbols after detection, so the last block covers symbols 217 to 232
after it. A scheduled window can open later in the preamble (60 symbols in, for example), and then
the last block is UW symbols 21 to 36. Its sum is then a small sum of UW chips at an arbitrary
angle, and loading it could put f far off. We therefore load only when the last block is clean:

* The CORDIC returns the magnitude of the last block's mean with the angle. The load goes ahead only
  when that magnitude is at least 3/4 of a clean preamble block, which is sqrt(2)/32 x 1.647 times
  the amplitude (1/16 - 1/128 of it in the RTL). The amplitude is used rather than an earlier block
  because it is already in the context. Counted on the symbols alone, a block wholly on the UW gives
  at most 0.12 of a clean block over the four patterns. A test at 0.48 of a clean block let a late
  burst load (``late_esn0_short``, a window 50 to 100 symbols into the preamble at 10 dB), whose
  header then failed, so the test stays at 3/4. The block is summed at the early frequency, so a
  clean block reads near 1 whatever the coarse error, and with noise it spreads by about 0.12 at
  4 dB. Block 8 takes the same test for the early frequency on symbol 49.
* The load is skipped once ``uw_found`` is set. With detection 88 or more symbols into the preamble
  the UW is found before symbol 97, and then no block angle is requested and the NCO is not touched,
  so the rotation and residual angle from frame sync stay as they are.

When the load is skipped the loop keeps the frequency its integrator reached before the hold, and
``carrier.loaded`` stays clear for the rest of the burst (see Late detection). A last block that
runs a few symbols into the UW can still pass the test. Counted on the symbols alone, the worst
angle error of a block that passes is 21.8 degrees (6 or 7 UW symbols in the block). It enters L
once, which puts f 4.7e-4 cycle per symbol (0.06 bin) off, and the loaded phase 14 degrees off.

Frame sync then adds the residual angle of the UW correlation to the NCO, so the header starts
with the correlation's own phase error, and the entry gear has to pull in only that.

Carrier follow
--------------

Past its last candidate a search holds as long as it keeps seeing carrier blocks (frame sync
page), for example on a payload of 0x00 bytes that runs up to the next burst's preamble. The loop
is in the hold there, so on its own it would stay at the payload's frequency, and a next burst a
few FFT bins away would then miss its UW. From tracked symbol 305 until the UW is found we
therefore let the loop follow the carrier from block to block. The point at tau, as the loop NCO
turns it (the point the phase detector sees), is summed in halves of 8 symbols (305 to 312, 313
to 320, and so on) in ``carrier.estimate_sum``, and two halves make a block (305 to 320, 321 to
336). Beside each half's sum we add up the magnitude estimates max(\|I\|, \|Q\|) + min(\|I\|,
\|Q\|)/2 of its points. On the symbol after each half its sum takes the vectoring slot of the
preamble blocks, which is idle from symbol 98 on, so no CORDIC pass is added.

The tests compare each half with its own points, so they hold at any level of the carrier:

* A half is clean when its level reaches 5/8 of its magnitude sum and 1/16 of the nominal level
  of 8 preamble symbols. UW chips and noise fail the first test, and a guard fails the second.
* A block is clean when both halves are clean and the smaller level is at least 5/8 of the
  larger.
* The block angle is the first half's angle plus half the turn t between the halves, with t
  wrapped to half a cycle.
* A step is taken when the block is clean, the block before it was clean, and all four half
  levels reach 5/8 of the largest of them. The step s between the block angle and the reference
  is unwrapped around 2t, s = 2t + wrap(angle - reference - 2t), so it is unambiguous up to 8 bins.
  The frequency moves by s/32 cycle per symbol, half the residual the step shows, and the
  reference becomes the block angle plus s/4.
* A clean block without a step makes its angle the reference and keeps its two levels. A block
  that is not clean clears the reference.

The phase is never turned. As an example, a new carrier 2 bins (0.0156 cycle per symbol) off
turns a half by 0.125 cycle and a block by 0.25 cycle. The first clean block on it sets the
reference, the next step takes out 1 bin and every later one half of what is left. A guard of 8
symbols always leaves one half around it weak, so a block that holds the new burst's own phase
jump never takes part in a step, and a next burst 10 dB stronger than the payload takes no step
inside its UW, because a half of UW chips sums to well below 5/8 of its magnitudes.

The half level out of the CORDIC carries its gain and 1/16 of the sum. The magnitude test
compares it with 1/16 + 1/512 of the magnitude sum, an effective fraction of 0.626. The nominal
level of a half is sqrt(2)/64 x 1.647 of the amplitude, and the floor of 1/512 + 1/4096 + 1/16384
of the amplitude is 0.062 of it. The four-level test needs only four compares, because the kept
levels of the block before have passed the block test already: each of this block's levels must
reach 5/8 of the kept larger one, and the kept smaller one must reach 5/8 of each of this block's.

The follow can also start early. A window that opens on a constant run inside a failed payload
tracks the run, the payload's data after it and then the next preamble, often on another carrier.
The estimate is spoiled, so it is not loaded, and the loop holds at the run's frequency, where
the next UW can come well before symbol 305 and be missed. A search that did not load the
estimate and in which frame sync has seen a data block therefore starts at the first block start
(a symbol count of 1 modulo 16) from symbol 113 on, one block after the load, and from there runs
exactly as from 305. We read the data block count from ``fsync.blocks.data_seen`` in the context
of the start symbol. That context is the write-back of the symbol before it, and the last search
block ended on the symbol before that (counts of 15 modulo 16), so the count is the one the
floating-point receiver uses. A normal burst that missed the load was detected late, so where it
starts early its blocks hold UW chips and header symbols, which are never clean, and no step is
taken.

Every step also restarts the amplitude from the carrier being followed. Until then the amplitude is
the one the search took on its first 64 symbols, which for a link on a carrier payload is the
payload's level, and a next burst 6 dB weaker would meet a UW threshold at its own peak and a lock
floor above its level. A half level L of a carrier means an amplitude of 64 / (sqrt(2) x 1.647) L,
so the step writes 6.875 times the sum of its four half levels (the two of the block and the two
kept from the block before) into ``carrier.amplitude``, and sets ``level_restart`` in the record.
Frame sync then sets its UW window level to the same value (Frame sync page, UW search). We take the
four halves rather than the block alone because 32 symbols keep the estimate about as quiet as the
64-symbol average at 4 dB (8 % against 6 % standard deviation), and we tie the restart to the step,
not to a clean block, because two clean blocks in a row with even levels are rare on noise. As an
example, a 0x00 payload at 800 LSB followed by a burst at 200 LSB gives clean blocks on the new
preamble at a quarter of the nominal level, which pass the floor of 1/16, and the second of them
restarts the amplitude at the new burst's level about 200 symbols before its UW.

Every clean block also hands its block angle to frame sync, rounded to 13 bits of a cycle, in the
record of the symbol after it (``seed``, with a valid bit). There it restarts the preamble
reference of the reported UW rotation (Frame sync page, Reported rotation), so a UW found past the
last candidate is reported against the preamble in front of it.

The follow state lives in fields that are idle after the load, so the context does not grow:

.. list-table::
   :header-rows: 1

   * - Field
     - Contents from the follow start
   * - ``carrier.lag_sum``
     - magnitude sum of the half being summed (17 bits), first half's level and clean flag
   * - ``carrier.early``
     - follow flag (bit 27), smaller and larger level of the last clean block, and whether the
       reference is valid
   * - ``carrier.estimate_phase``
     - first half's angle, in the top 20 bits
   * - ``carrier.last_angle``
     - reference angle

The follow flag holds from the start to the UW. The early frequency uses only the low 24 bits of
``carrier.early``, and bit 27 is a copy of its sign there, so the long preamble blocks from symbol
49 to the load clear it, and it reads 0 from symbol 98 to the start. The start sets the flag and
clears the reference. ``carrier.symbol_count`` has 16 bits and saturates. It has to
count past 305 and on to tracked symbol 32,767, where a held search ends at the latest. The gear
is held from symbol 305 on in any case, because the 16-bit distance from the detection that
freezes the loop wraps after 16,384 symbols. Before the start and after the UW nothing changes
but the cleared flag bit, so no normal burst sees the follow.

The follow keeps one adder or compare to a stage. The magnitude threshold, the floor and the 5/8
levels of the context's halves are registered on the measure cycle, the half tests and the turn on
the cycle after the half angle, the block tests, block angle and step residual a stage later, and
then the step. The restart adds the kept pair on the measure cycle and all four levels a cycle
later, forms 7 times and 1/8 of the sum on the next and subtracts them on the cycle of the step, and
the soft quantizer writes the result over its own average a cycle after that, two cycles before the
record leaves. The new frequency shares one register with the early frequency of symbol 49, so the
update of ``freq`` has no more inputs than before.

After the UW
------------

The decision-directed detector above fades between 40 and 50 degrees. There, the sample of the
other rail half a symbol off its peak (about 1.24 A when its neighbours agree) leaks into the
decision rail through the phase error and flips the decision. In the entry and recover gears we
therefore use only the terms where the other rail changes sign, since its mid-symbol sample is
then near zero and the decision holds up to 90 degrees:

  e = [b(k-1) != b(k)] sign(I(tau)) Q(tau) - [a(k-1) != a(k)] b(k-1) I(tau(k-1)+2)

where a and b are the I and Q decisions. The I term needs the next I decision, so it is taken
one symbol late from the I value, and the two signs, kept in the context. Both terms are skipped on
the first symbol after the UW because frame sync has just turned the NCO. The detector has half
the gain of the plain one near lock, which the entry gear makes up with 2\ :sup:`6`. The plain
detector returns in the track gear because it has the lower phase jitter near lock.

The entry gear has no integrator, so a large starting error does not wind the frequency up while
the phase comes back. The recover gear then takes out the frequency error the preamble estimate
left. A burst without the load needs more than that, and its gears are described under Late
detection. In the unit test at 6 dB a kick of 40 degrees at the UW is down to a mean of 3.5 to 6.6
degrees over data symbols 64 to 191.

A payload of 0x00 or 0xFF bytes is a constant carrier, and it starts 46 symbols after the UW,
inside the recover gear. There the transition detector sees no real transitions, only decisions
that noise flips. A flip on the Q rail adds a Q(tau) term and a flip on the I rail subtracts an
I(tau+2) term, and on a constant carrier both samples sit on the constant point, so each term is
about as large as the rail amplitude and always has the same sign. A phase error shrinks one rail,
which then flips more often, and its terms turn the phase further the same way. The detector
therefore pushes the phase away from the point, and the recover gear's integrator winds up with
it. At 4 dB the walk passes 45 degrees before the lock detector's activity gate closes, because the
flips keep the activity up, and the plain detector of the track gear then pulls the carrier to the
next point.

We therefore run a recover gear symbol in the track gear when the decision activity in its context
(Amplitude, lock and Es/N0) is below 30 (``ConstantActivity``). The plain detector works on a
constant carrier, because both of its samples then lie on the point, and the track gear's gains
are those of a settled loop. The activity restarts full at 31 and random data keeps it near there,
so the switch comes a few symbols into a constant stretch, while the phase is still close to its
point. The plain detector pulls to the nearest of the four points, so a stretch that starts at 45
degrees stays there. Random data takes the activity below 30 on about one symbol in eleven
noise-free, and those symbols get the track gear too, which near lock only slows the recover gear
a little. The entry gear is left as it is, since the header always fills it. The switch needs no
context bits of its own, because the activity is already stored for the lock detector.

The slips come from the measurement in ``dv/model/constant_slip.py``. It sends 500 bursts at each
point with every inner rate, both RS codes, I from 1 to 4 and k' over the whole range, the carrier
ahead of the matched filter anywhere up to 0.25 of the symbol rate with the acquisition range at
0.25, and counts the bursts whose NCO ends a quarter cycle or more from the sent carrier, against
its phase on the first symbol after the UW. A run is a stretch of 32 to 200 bytes of 0x00 or 0xFF
inside random data. Random payloads give the reference. The rows below are the slipped bursts of
500, from ``dv/model/constant_slip.py`` with its defaults (seed 11) after the switch and with
``--constant-activity 0`` before it, on b6c7509.

.. list-table::
   :header-rows: 1

   * - Payload
     - 4 dB, before
     - 4 dB, after
     - 6 dB, before
     - 6 dB, after
     - 10 dB, before and after
   * - every byte 0x00
     - 73
     - 6
     - 17
     - 0
     - 0
   * - every byte 0xFF
     - 64
     - 22
     - 11
     - 1
     - 0
   * - a run of 0x00 or 0xFF
     - 8
     - 8
     - 0
     - 0
     - 0
   * - random
     - 2
     - 3
     - 0
     - 0
     - 0

Every burst that slipped was lost. The bursts that slipped before the switch had a median residual
frequency of 3.4e-4 cycle per symbol at their first payload symbol, against 2.0e-4 for all, and
their phase was already about 0.12 cycle (43 degrees) off where the activity gate closed, so the
walk came from the detector and its integrator, not from a coasting NCO. The other losses come
from noise and, at the higher inner rates, from the offset's ISI, which costs random payloads
more than constant ones (at 6 dB 186 random and 50 of 0x00 lost before, 189 and 18 after). Payloads
of 0xFF still slip 22 times at 4 dB, mostly at inner rates that lose the burst anyway, and
within the constant stretch. Why they slip more often than those of 0x00 has not been traced.

Late detection
--------------

A scheduled window can open well into the preamble, and the detection point D is then the window's
``open_at``. The last block is clean preamble only for D up to 24 symbols into the preamble, so
later bursts reach the UW without the load and with whatever frequency the loop found on the
preamble that was left. For D = 100 that is 20 symbols, 4 of them in the pull-in gear. The FFT
leaves up to 0.3 bin (0.0023 cycle per symbol), so such a burst can arrive at the UW with most of
that error.

We measured the old behaviour in the late-detection run of the unit test (6 dB, 0.125 of the symbol
rate, 0.3 bin of residual). The failing channels did not suffer a false lock of the transition
detector or a wrong rotation, because the frame sync stand-in applies the true rotation. They
carried 0.0011 to 0.0018 cycle per symbol of frequency error past the UW.

.. list-table::
   :header-rows: 1

   * - Point (old behaviour)
     - Channel 4, D = 60
     - Channel 6, D = 100
   * - Hold
     - D + 928, UW symbol 36, 0.00109 cycle per symbol
     - none, the UW is found at tracked symbol 84
   * - Frequency error at the end of the UW
     - 0.00109 cycle per symbol
     - 0.00183 cycle per symbol
   * - Phase error, mean over the UW and at its end
     - 23.1 and 33.7 degrees
     - 28.8 and 51.4 degrees
   * - Phase error after the frame sync preset
     - 14 degrees
     - 23 degrees
   * - End of the entry gear
     - 9 degrees, frequency unchanged
     - 26 degrees, frequency unchanged
   * - End of the recover gear
     - 31 degrees, 0.00105 cycle per symbol
     - 31 degrees, 0.0015 cycle per symbol
   * - Track gear
     - 45 to 63 degrees, 161 lock drops
     - 31 to 45 degrees and rising, 94 lock drops

The entry gear has no integrator and the recover gear's integrator has a time constant of about
256 symbols, so the frequency error reaches the track gear almost untouched. There the static
phase error is the frequency error over 0.0028 cycle per symbol, which is already 23 degrees for
0.0011. Noise and the data push it past 40 degrees, where the plain detector fades, and the loop
drifts towards the neighbouring lock point at 90 degrees. The 58 to 70 degrees seen at the end of
the payload are that drift. On channel 6 the preamble detector also ran on 8 UW chips in the
pull-in gear and raised the error from 0.0011 to 0.0017 cycle per symbol before ``data_seen``
switched it to decisions.

We fixed it in three steps, each applied only where it is needed:

* Before the UW the data score stops the loop at the first UW chip and holds it for good from the
  symbol after ``data_seen`` (see Carrier). The UW then never moves the loop, and the UW
  correlation sees an NCO at a fixed frequency, so its residual angle is the phase error at the
  middle of the held span.
* Frame sync measures the frequency error from the UW of a burst without the load (the phase of
  the first half against the whole UW) and adds it to ``carrier.freq``, and it adds the walk from
  the middle of the UW to the header to the phase with the residual angle (frame sync page, UW
  frequency estimate). The header then starts with the error of that estimate instead of the
  walk.
* The load sets ``carrier.loaded``. A burst that reaches the UW without it runs the recover gear
  with a frequency gain of 2\ :sup:`-1` up to symbol 191 after the UW, instead of 2\ :sup:`-2`
  up to symbol 95. The UW estimate is noisier than the preamble estimate and has a pattern bias
  of up to 6.8e-4 cycle per symbol, and the longer recover gear keeps the transition detector,
  which holds up to 90 degrees, until that error is small enough for the track gear.

The entry gear has no integrator in either case. Before the UW estimate a burst without the load
ran it with a frequency gain of 2\ :sup:`1`, to take out up to 0.0023 cycle per symbol within 32
symbols. Once the UW estimate had taken that error out, the same gain only turned the transition
detector's noise into frequency. In the late-detection run at 6 dB (``make unit-demod`` with
``+late_detection``, channel 7, with the UW estimate and that gain) it moved a burst that left
the preset with no frequency error to 1.0e-3 cycle per symbol by the end of the entry gear, and
the mean phase error over data symbols 64 to 191 reached 15.9 degrees. Bursts with the load keep
the gains of the table above exactly.

The walk from the start of the hold to the end of the UW is the held frequency error times the
held symbols. The largest we measured is 50.0 degrees, at 10 dB with detection 100 symbols into
the preamble and the hold from tracked symbol 27 (``make unit-demod`` with ``+late_sweep``, see
Verification). At 6 dB the late-detection run reaches 43.2 degrees. For comparison, the FFT's
worst residual of 0.0023 cycle per symbol held over the whole 64-symbol UW gives 53 degrees.
The residual angle removes the mean of that walk, and the UW frequency estimate removes the rest
up to its own noise.

Amplitude, lock and Es/N0
-------------------------

The amplitude is the average of \|I(tau)\| + \|Q(tau+2)\| (about 2A, with the CORDIC gain of 1.647
included) over the first 64 tracked symbols, which lie on the preamble, and is held for the rest of
the burst, unless a step of the carrier follow restarts it (Carrier follow). It is a running mean
whose step is set by the leading one of the count, from 1 on symbol 0 to 1/64 on symbol 63, so the
last 16 symbols carry 39 % of the weight and the estimate is as noisy as a plain mean over 54
symbols. The lock floor below is a fixed fraction of it, so a noisier estimate would move the floor
with it. The soft decision is round(8 x / amplitude) limited to [-7, 7], so a rail amplitude A gives
4. The division is a shift by the amplitude's leading one and a multiply by a 16-entry reciprocal
table of its mantissa.

The lock detector restarts on the first symbol with ``uw_found`` set and keeps two averages: the
level \|I(tau)\| + \|Q(tau+2)\| over 32 symbols, and the surplus of the decision rails over the
cross rails (\|Q(tau)\| + \|I(tau+2)\|) over 128 updates, which starts at 1/8 of the amplitude.
``locked`` drops when the level falls below 5/8 of the amplitude or the surplus turns negative.
When the signal goes away the level crosses in about 20 symbols at 10 dB. Before the UW ``locked``
reads 1.

The surplus comes only from transitions. Q(tau) lies halfway between two Q symbols, so it is near
zero when they differ and as large as Q(tau+2) when they agree, and I(tau+2) behaves the same way
on the I rail. Without any transition all four magnitudes are equal. A payload of 0x00 or 0xFF
bytes codes to a constant carrier (the format has no scrambler), so an average over every symbol
would decay to zero on such a run, and noise would then take it negative and truncate a good
burst. The surplus therefore moves only while the payload is modulated. A decision activity of
5 bits counts it. It restarts full (31) at the UW, and on every symbol it gains 2 for each rail
whose decision differs from that rail's decision on the symbol before and loses 1, limited to 0
and 31. A symbol updates the surplus only if the activity stood at 16 or more before it. The
restart symbol updates it and counts no change, because its previous decisions were taken before
frame sync turned the NCO.

Random data adds 1 to the activity per symbol on average, so it stays full. A constant run at
4 dB loses about 0.6 per symbol and closes the gate some 28 symbols into the run, and the surplus
then holds until data comes back, as does the timing loop (Timing). The carrier loop reads the
same activity at 30 (After the UW). We read the gate from the
earlier symbols only. A first version moved the surplus on the symbols whose own Q decision had
changed, and that selection is correlated with the surplus terms, so a carrier parked 90 degrees
off read as locked at 4 dB. With the activity gate a 90-degree carrier step in random data
truncates as before, 43 to 113 symbols after the step at 4 dB in the floating-point receiver. The
activity lives in the bits of the data score, which is dead once the UW is found (Context).

Both averages sit closest to their limits at low Es/N0 with the carrier ahead of the matched
filter. Noise fills in the zero crossings of the cross rails, so at 6 dB the surplus averages
only about 0.13 of the amplitude near zero offset. Towards the edge of the range the filter takes
level off the data symbols but not off the preamble that set the amplitude, and the other rail's
chips leak onto the decision and the cross rails alike, so level and surplus both drop. The table
gives the lock terms of the floating-point receiver, which computes them as the block does, on
the short bursts of ``toa_offset`` (rate 1/2, RS(255,239), k' up to 8) with the carrier ahead of
the filter. Level and surplus are given as fractions of the amplitude, as the mean of their terms
over the bursts that decode and as the lowest value that their averages reached on any such burst.
The rows come from ``dv/model/lock_margin.py --esn0 6 --low 0 --high 0.1875 --bursts 1000``,
``--esn0 6 --bursts 3000`` and ``--esn0 4 --bursts 1000``, each with the default seed 11.

.. list-table::
   :header-rows: 1

   * - Es/N0, offset
     - Bursts, decoded
     - Level, lowest
     - Surplus, lowest
     - Lock dropped, on decodable bursts
   * - 6 dB, 0 to 0.1875
     - 1,000, 1,000
     - 0.979, 0.705
     - 0.135, 0.042
     - 0, 0
   * - 6 dB, 0.1875 to 0.25
     - 3,000, 2,952
     - 0.916, 0.653
     - 0.115, 0.007
     - 6, 0
   * - 4 dB, 0.1875 to 0.25
     - 1,000, 822
     - 0.934, 0.659
     - 0.093, 0.000
     - 15, 0

So the lock test ends no burst there that would have decoded, but the margin at the edge is thin.
At 6 dB 1 % of the bursts reach a level below 0.70 or a surplus below 0.042, and at 4 dB one
surplus touched zero. A longer level window would widen the level's margin, but the level is also
what detects a carrier drop, and at 64 symbols a drop would take about twice as long to truncate.

Es/N0 comes from two sets of decision-directed moments, both started on the first symbol with
``uw_found`` set. The plain set takes a1, the average of \|I(tau)\| + \|Q(tau+2)\|, and a2, the
average of I(tau)\ :sup:`2` + Q(tau+2)\ :sup:`2`, and reads Es/N0 = a1\ :sup:`2` /
(2 a2 - a1\ :sup:`2`). The equalized set takes the same two averages on the decision samples of
four symbols earlier, after the ISI described below has been taken off them, together with i2,
the average of the squared ISI taken off, and reads (a1\ :sup:`2` + 2 i2) / (2 a2 -
a1\ :sup:`2`). The averages start as means whose step is set by the leading one of the count and
become 256-symbol running averages. Each ratio goes through a leading-one detector and a 32-entry
log2 table and is scaled to 0.25 dB as 193/1024 of the log2 difference in 1/64. The data reading
is the larger of the two, and the plain set alone over the first four symbols. From the fifth
symbol on it is pooled with the preamble moments (Preamble moments below). The record carries the
value from the moments before its own symbol. A noise moment of zero or less gives 40 dB, and no
moments give 0.

A carrier offset ahead of the channelizer's matched filter makes the effective pulse complex. Its
odd imaginary part puts the other rail's chips onto each decision sample, at
c = Im p(T/2) = -1.0 f, Im p(3T/2) = 0.73 f and smaller terms further out, relative to the peak,
and its real part is no longer a Nyquist pulse, so the own rail's neighbours leak by about
2 f\ :sup:`2` each. The ISI power per rail is about 3.6 c\ :sup:`2` A\ :sup:`2`, which caps the
plain moments at 14.4 dB at f = 0.1 and 12.5 dB at f = 0.125 whatever the real noise. A carrier
phase error leaks the other rail's chips too, with even weights. This is the physics of the
channel and not a fault of the test bursts, and no phase or timing adjustment removes the offset's
part.

The equalizer takes both kinds of leak off. Twelve taps weigh the other rail's chips 0.5, 1.5,
2.5 and 3.5 symbols before and after the sample and the own rail's symbols 1 and 2 before and
after it, which leaves the offset's ISI 36 dB below the signal up to f = 0.2 and 31 dB below at
0.24. The two rails share the taps, with the other rail's chips entering the Q rail negated,
because the leak changes sign between the rails. The sample is taken four symbols late, when the
decision of its last chip is known. Chips before the sample enter with the sign of their equalized
decision and the others with their plain decision. The front end sums the signed taps from the context on
the issue (``sw_esn0_predict``) and the record carries the two sums to the back end, which adds
the Q rail's last chip (the I decision of the present symbol), takes the sums off the delayed
samples and updates the moments and the taps.

The taps do not start from zero, because the ISI weights are known functions of the offset. On
the first symbol with ``uw_found`` set the back end loads them from a 32-entry table indexed by
\|f\| in 1/128 cycle per symbol, where f is the total frequency (``coarse_freq`` + ``freq``) in
that symbol's context and the last entry covers 31/128 and above. An entry holds six weights in
2\ :sup:`-10` of the amplitude, those of the other rail's chips 0.5, 1.5, 2.5 and 3.5 symbols
before the sample and those of the own rail's symbols 1 and 2 away, and six multipliers scale
them by the amplitude. The chips after the sample take the weights of the chips before it with
the opposite sign, the cross weights change sign with f, and the own weights do not. At
f = +0.1, for example, the taps of the chips 0.5 symbol before and after the sample start at
+0.047 and -0.047 of the amplitude and those of the own neighbours at +0.012. The table is
written by ``rtl/demod/gen_esn0_tables.py`` from the pulse at the decision sample,
q(t) = exp(-j 2 pi f t) (g exp(j 2 pi f t) * g)(t) for the unit-energy root raised cosine g, at
the centre of each bin. The chip m + 0.5 symbols before the sample weighs -Im q(m + 0.5), the
symbol d away Re q(d), each over the preamble's level 2 sum Re q(k).

From there the taps learn by LMS with the error e = y - sign(y) a1/2 of both rails, by
2\ :sup:`-s` (e\ :sub:`I` d\ :sub:`I` + e\ :sub:`Q` d\ :sub:`Q`) for the regressors d, where s is
one more than the leading one of the sample count, at least 8 and at most 9. Larger first steps
would throw the seeded taps about on the noise of the first few samples. The ISI taken off counts
as signal, because the offset only moved it out of the decision sample.

What the taps cannot take back is the part of the burst's energy that the offset moves out of the
matched filter's band, 0.12 dB at 0.1, 0.25 dB at 0.15, 0.43 dB at 0.2 and 0.61 dB at 0.24 of the
symbol rate (-10 log10 of q(0)\ :sup:`2` plus twice the squares of -Im q(m + 0.5) and Re q(d)
over the six taps). The Interface's
Es/N0 is that of the burst as sent, so ``sw_esn0`` adds this loss back. A second 32-entry table
on the same index, written by the same script, gives it in 1/64 of log2, and it is added to the
log2 ratio before the scaling to 0.25 dB, with f from the context of the symbol whose record
carries the reading. The 40 dB ceiling and the 0 without moments take nothing. A burst whose
carrier offset lies after the filter, as some tests send it, has no such ISI. The seeded taps then
add some, but the plain set reads higher and is taken, and the loss adds at most 0.12 dB up to
0.1 of the symbol rate.

On a payload of constant bytes the regressors repeat the symbol itself, and the taps would drift
along it. The equalizer therefore acts and learns only while the lock detector's decision
activity stands at its gate. Below it the equalized set averages the samples as they are.

Each set reads low from its own flaw, the plain one from the ISI it keeps and the equalized one
from the noise of its taps and from wrong decisions among its regressors, which is why the larger
reading is taken. Without ISI the taps only add noise (about 0.4 dB on the 46 symbols of a header
at 10 dB in the floating-point receiver), the plain set usually wins, and the readings are those
of the plain moments. The equalizer costs 391 bits of context per channel (the taps, the four
delayed samples and seven decisions, and the equalized moments), which is nine more
``fakeregfile_32x46`` macros in the context store of either build, two sums of 16 bits and the
6-bit offset index and sign in each entry of the record FIFO, eight more multipliers in the back
end (twelve in all, six of them the 8 by 19-bit seed products) and one more in ``sw_esn0``,
besides the two adder trees of the front end. The seeds add no context, because they are loaded
into the taps.

Preamble moments
~~~~~~~~~~~~~~~~

A ``hdr_fail`` report is taken on the symbol after the header, so its data moments cover only the
46 header symbols, and one such reading scatters by about 0.8 dB. The UW cannot be added, because
its symbols carry the residual angle that frame sync only measures at the end of the UW. We
therefore also take data-aided moments on the tracked preamble (``sw_esn0_preamble``). The
preamble is an unmodulated carrier, so after the matched filter it keeps its full level at any
offset of the range (the roll-off's flat band reaches 0.325 of the symbol rate), it carries no
ISI, and it has no decision errors. With S\ :sub:`I` and S\ :sub:`Q` the sums of I(tau) and
Q(tau+2) and S\ :sub:`2` the sum of their squares over n symbols, the preamble reads

  Es/N0 = (S\ :sub:`I`\ :sup:`2` + S\ :sub:`Q`\ :sup:`2`) / (n S\ :sub:`2` -
  S\ :sub:`I`\ :sup:`2` - S\ :sub:`Q`\ :sup:`2`)

A steady phase error only moves the point between the two means and costs nothing, but a phase
that moves within the sums adds about 2 A\ :sup:`2` times its variance to the noise. The sums
therefore start at tracked symbol 16, after the phase gear, and end with symbol 95, before the
hold and the load turn the NCO. In the floating-point receiver a start at symbol 8 read 0.44 dB
low at 20 dB and a start at 16 read 0.12 dB low.

The UW must stay out of the sums, also after a late detection, where it starts inside the
window. Before the UW the timing is free, so a UW chip can be sampled near zero and is not always
recognizable on its own symbol. Each sample therefore enters the sums four symbols after it was
taken, from the context's delayed samples (``carrier.delayed``, which the equalizer keeps anyway).
From symbol 12 on the sums stop for good once any rail of the present points at tau and tau+2
falls below -A/2 (a quarter of ``carrier.amplitude``), or once the data score has set
``data_seen``. Samples still in flight are then dropped. Over 1,000 late short bursts at 10 dB in
the floating-point receiver, no UW chip reached the sums (with the decision rails alone in the
test, 20 did). At 6 dB noise stops the sums early on about one burst in five, which only shortens
them. A UW found after symbol 320 cannot follow the preamble that the window lay on, so the sums
are cleared there, and a follow step clears them as it restarts the amplitude.

Once the equalized set has samples and n is at least 16, the preamble reading P is pooled with the
data reading D in the log domain as D + w (P - D). The weight w stands for n / (n + m), with m
the data moment count (at most 256). It comes from a 32-entry table of 32 / (1 + 2\ :sup:`-t/4`)
in 1/32, where t is the difference of the two counts' logs in quarters (four times the leading
one's position plus the two bits below it), limited to -16 to 15. For example, a ``hdr_fail``
reading with 80 preamble symbols and 46 header symbols takes w = 21/32, and a long burst at 256
data symbols keeps w = 7/32. The filter loss is added to D only, because the preamble loses no
level to the offset. In ``sw_esn0`` the preamble ratio runs a stage behind the data ratios (three
multipliers for the two squared sums and n S\ :sub:`2`), the weight product takes two more
stages, and the reading is ready 12 cycles after the issue.

The sums cost 84 bits of context per channel (``carrier.preamble_moments``: the count of 7 bits,
two sums of 21, the square sum of 34 and the stop flag). With the 21 bits of frame sync's narrow
rotation reference the whole context is 1,476 bits, which takes the context store from 30 to 33
``fakeregfile_32x46`` macros in either build. The back end adds two multipliers for the
squares, ``sw_esn0`` four, and the record path an 8-bit FIFO of four entries.

The table gives the share of readings more than 1.5 dB from the sent Es/N0 in the floating-point
receiver, 1,000 bursts per row, with the carrier ahead of the matched filter, from
``dv/model/esn0_pooling.py`` with the row's ``--kind``, ``--esn0``, ``--low``, ``--high`` and
``--window`` and the default seed 11, on 7232f0a. Header rows are the readings after the header,
the others the last reading of short bursts (rate 7/8, k' = 1) and of long ones (about 470
symbols).

.. list-table::
   :header-rows: 1

   * - Readings
     - Es/N0
     - Offset
     - Data moments alone
     - With the preamble
   * - After the header
     - 6 dB
     - 0 to 0.18
     - 8.0 %, mean +0.36 dB
     - 2.4 %, mean +0.25 dB
   * - After the header
     - 10 dB
     - 0 to 0.18
     - 7.4 %, mean -0.10 dB
     - 0.0 %, mean -0.05 dB
   * - After the header
     - 14 dB
     - 0 to 0.18
     - 6.4 %, mean -0.19 dB
     - 0.0 %, mean -0.08 dB
   * - After the header
     - 20 dB
     - 0 to 0.18
     - 10.9 %, mean -0.53 dB
     - 0.1 %, mean -0.26 dB
   * - After the header, windows 50 to 119 symbols in
     - 6 dB
     - 0 to 0.1
     - 9.6 %, mean +0.23 dB
     - 6.3 %, mean +0.25 dB
   * - Short burst, windows 50 to 119 symbols in
     - 10 dB
     - 0.05 to 0.1
     - 2.0 %, mean -0.26 dB
     - 1.4 %, mean -0.23 dB
   * - Long burst
     - 12, 16, 20 dB
     - 0.125
     - 0 %, 0 %, 0 %
     - 0 %, 0 %, 0 %
   * - Long burst
     - 12, 16, 20 dB
     - 0.24
     - 0.5 %, 12.7 %, 50.1 %
     - 0.0 %, 2.7 %, 32.1 %

At 6 dB the header's decision errors still raise the data reading, so the misses there lie on
the high side. A late window leaves few preamble symbols, so short late bursts gain little. In
the top-level bench at seed 11 (small build, short form), ``holdoff_hdr_fail``,
``holdoff_payload``, ``chain_runs``, ``esn0_hdr_offset`` and ``late_esn0_short`` pass with the
preamble moments, while ``holdoff_6db`` (burst 4, 8.25 dB for 6 dB), ``uw_block_miss`` (burst 75)
and ``esn0_short_offset`` (burst 60, window 94 symbols in, where fewer than 16 preamble symbols
precede the UW) still read outside the tolerance (README, Known issues). These ran as
``make run-top-<test> SHORT=1 SEED=11`` on 7232f0a.

The Es/N0 sweep of the unit test runs 128 bursts of 400 data symbols at 0.125 of the symbol rate,
half of them at each sign, with the other settings of the second set. It is started with::

  make unit-demod BUILD=small SEED=11 \
    SIM_ARGS="+verilator+rand+reset+2 +verilator+seed+11 +seed=11 +esn0_sweep"

The table gives the reading at the last symbol minus the true Es/N0, in the small build on
30f5db3. The large build's sweep reads -0.16, -0.20, -0.30 and -0.95 dB on average, with no
burst outside.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Bursts
     - Mean
     - Standard deviation
     - Range
     - Outside the tolerance
   * - 12 dB
     - 32
     - -0.20 dB
     - 0.27 dB
     - -1.0 to +0.25 dB
     - 0
   * - 16 dB
     - 32
     - -0.16 dB
     - 0.24 dB
     - -0.5 to +0.5 dB
     - 0
   * - 20 dB
     - 32
     - -0.32 dB
     - 0.27 dB
     - -0.75 to 0 dB
     - 0
   * - 24 dB
     - 32
     - -0.77 dB
     - 0.39 dB
     - -1.75 to -0.25 dB
     - 0 below 18 dB

The tolerance is 1.5 dB up to 20 dB and a reading of at least 18 dB above, and every burst meets
it, so the sweep passes. With the preamble moments pooled in (on 7232f0a, small build) the means
are -0.12, -0.15, -0.25 and -0.66 dB and the standard deviations 0.22 to 0.32 dB, again with no
burst outside. The readings sit below the true Es/N0 by what the equalizer leaves,
which grows with the Es/N0.
The sweep's bursts are detected 8 to 24 symbols into the preamble and get the load, so the late
restart below leaves them alone.

Above 0.2 of the symbol rate the estimate still misses the tolerance at high Es/N0 (README, Known
issues). There the eye is nearly closed, about 1 % of the plain decisions are wrong at 20 dB and
5 % at 10 dB at 0.25 in a floating-point replay of the channel, and the wrong ones among the later
chips leave part of the ISI on the equalized samples.

Es/N0 after a late detection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A burst without the load restarts both sets of moments 48 symbols after the UW, the equalized
set on the sample taken then, while its taps, seeded at the UW as for any burst, go on learning.
Its header starts with the error of the UW frequency estimate, the entry gear pulls that in
without an integrator, and the recover gear's integrator starts at symbol 32 with a gain of
2\ :sup:`-1`. Over those 48 symbols the phase moves by a few degrees, and the other rail's
half-symbol sample leaks into the decision through it. At high Es/N0 that leak is larger than the
noise. From symbol 48 the averages start again as plain means, so the restart costs nothing but
symbols.
``carrier.moment_count`` still counts from the UW, because it also selects the loop gears.

The shortest burst (rate 7/8, I = 1, k' = 1) has only about 125 symbols after the UW, all of them
in the recover gear, so it has no settled part to average. We chose the restart from the records
of the 48 bursts of ``late_esn0`` (windows 100 symbols into the preamble at 0.125 of the symbol
rate). Averaged over the 16 bursts at 20 dB, symbols 0 to 15 and 32 to 47 after the UW read
1.5 dB below the true Es/N0, and symbols 16 to 31 and those from 48 on 0.4 to 0.9 dB below. A
floating-point replay of the moments on those records with a restart at 0, 32, 48, 64 and 96
symbols gave a worst 20 dB reading 2.1, 1.9, 1.4, 1.5 and 2.5 dB low. A later restart takes out
little more of the bias and leaves too few symbols. The remaining bias at 20 dB is the recover
gear's phase wander, which the moments do not remove. The equalizer removes a steady phase
error's leak, but not a wander of a few tens of symbols. On the burst of ``late_esn0_short`` whose
reading is lowest, the plain moments read 8.75 dB for 10 dB over the 84 symbols after the restart,
with 16-symbol blocks from 7.9 to 9.9 dB, and a least-squares fit of all twelve taps over those
symbols leaves the same 8.8 dB. A late short burst at 0.05 to 0.08 of the symbol rate is therefore
read mostly from the plain set, as before.

.. list-table::
   :header-rows: 1

   * - Es/N0
     - Moments from the UW (mean, range)
     - Restart at 48 symbols (mean, range)
     - Both sets, restart at 48 symbols (mean, range)
   * - 10 dB
     - 9.80 dB, within 1.5 dB
     - 9.77 dB, 8.75 to 10.75 dB
     - 9.84 dB, 9.0 to 10.75 dB
   * - 14 dB
     - 13.81 dB, within 1.5 dB
     - 14.06 dB, 13.0 to 15.0 dB
     - 14.11 dB, 13.0 to 15.0 dB
   * - 20 dB
     - 19.19 dB, lowest 17.75 dB
     - 19.34 dB, 18.5 to 20.25 dB
     - 19.38 dB, 18.5 to 20.25 dB

All columns come from ``make top-late_esn0 BUILD=small SEED=11``, 16 bursts per level, the first
on the revision before the restart and the second on the plain moments with the predicted ISI
term. The test passes, but the lowest 20 dB burst reads exactly the 18.5 dB that the limit allows,
so another seed can fail it. These bursts (windows 100 symbols in) hold fewer than 16 preamble
symbols before the UW, so the preamble moments do not pool on them.

A late burst does pool the preamble moments that precede its UW once they reach 16 symbols, which
is the case for windows up to about 100 symbols into the preamble. They carry none of the recover
gear's wander, so they pull the reading of a short late burst towards the unbiased figure, by
their share of the symbols (Preamble moments).

Context
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``timing.mu``
     - Fraction of the next tau, 2\ :sup:`-16` sample
   * - ``timing.integrator``
     - Timing loop integrator, 2\ :sup:`-24` sample per symbol
   * - ``carrier.phase``, ``carrier.phase_fraction``
     - NCO phase at the last tau
   * - ``carrier.freq``
     - Loop frequency on top of ``coarse_freq``, 2\ :sup:`-24` cycle per symbol
   * - ``carrier.coarse_freq``, ``carrier.detect_count``
     - Copied from ``init`` on the first symbol
   * - ``carrier.locked``, ``carrier.uw_seen``
     - Last lock decision, and ``uw_found`` of the previous symbol
   * - ``carrier.symbol_count``
     - Tracked symbols, saturating at 255
   * - ``carrier.amplitude``, ``carrier.lock_energy``
     - 2A and the lock level, four fraction bits
   * - ``carrier.lock_metric``
     - Lock surplus, six fraction bits
   * - ``carrier.moment_count``, ``carrier.moment_abs``, ``carrier.moment_square``
     - Symbols since the UW (saturating at 256) and the plain Es/N0 moments
   * - ``carrier.equalized_abs``, ``carrier.equalized_square``, ``carrier.equalized_isi``
     - Equalized Es/N0 moments and the moment of the squared ISI taken off, in the units of
       ``moment_abs`` and ``moment_square``
   * - ``carrier.delayed``, ``carrier.past_sign_i``, ``carrier.past_sign_q``
     - Decision samples of the last four symbols, and the equalized decisions of the three I and
       four Q samples before the oldest of them
   * - ``carrier.taps``
     - The equalizer's twelve taps, eight fraction bits
   * - ``carrier.estimate_sum``
     - Preamble points of the current block, turned by the estimate's phase
   * - ``carrier.estimate_phase``, ``carrier.early``
     - The estimate's phase E at the last tau, and the early sum up to symbol 33 and the early
       frequency after it, 2\ :sup:`-24` cycle
   * - ``carrier.last_angle``, ``carrier.lag_sum``
     - Angle of the last block, and the weighted sum L of the steps so far, 2\ :sup:`-24` cycle
   * - ``carrier.previous_half_i``, ``carrier.previous_sign_i``, ``carrier.previous_sign_q``
     - I(tau+2) and the decisions of the last symbol, for the transition detector and the lock
       surplus
   * - ``carrier.score``
     - Before the UW, ``preamble.data_score`` and ``preamble.data_seen``, the evidence that the
       preamble has ended and the hold it starts. From the UW on, ``lock_activity``, the decision
       activity that gates the lock surplus
   * - ``carrier.loaded``
     - The preamble estimate was loaded, which selects the gains after the UW
   * - ``carrier.preamble_moments``
     - Preamble sums S\ :sub:`I`, S\ :sub:`Q` and S\ :sub:`2`, their count and the stop flag

On a ``first`` issue the timing and carrier sections are cleared and filled from ``init``, and
``uw_found`` is read as clear because the frame sync section is not valid yet. A ``flush`` issue
goes through the same pipeline and leaves with its context untouched and every computed field 0
except ``tau_position``, the instant the symbol would have had. Frame sync projects the end of a
payload truncated by the flush from it.
The frame sync section always passes through unchanged.

Verification
------------

The unit test (``dv/unit/demod``) draws bursts in NumPy: root-raised-cosine (0.35) transmit and
matched filters at 4 samples per symbol, a 256-symbol preamble, the UW and random data, a carrier
offset, a timing offset, noise and 12-bit quantization. The testbench stands in for the ingest
(issues at least 8 cycles apart, round robin, random context on the first issue) and for frame
sync (UW found at the first data symbol, rotation and timing preset from the true carrier and
instants). It runs channel 0 alone, resets with another channel's symbols in flight, and then runs
all channels interleaved. A second set of bursts follows, with the roles below, a coarse error of
up to 0.3 bin, and random offsets up to the edge of the range and kicks up to 40 degrees on the
other channels of the large build. The frame sync stand-in adds the kick to the NCO with the
rotation. The bound checker ``sw_demod_chk`` asserts the issue rules, the fixed latency, the
pass-through of the frame sync section and of flush records, the record FIFO, the block sum
request FIFO and the slot of the block sum after the fifth interpolant. It also asserts that from
symbol 96 to the UW the loop frequency moves only on the load and on a follow step.

.. list-table::
   :header-rows: 1

   * - Channel of the second set
     - Es/N0
     - Offset
     - Kick
   * - 0, 1
     - 6 dB
     - +0.125, -0.125
     - +40, -40 degrees
   * - 2, 3
     - 6 dB
     - +0.125, -0.125
     - none
   * - 4, 5
     - noise-free
     - +0.125, -0.125
     - none
   * - 6
     - 24 dB
     - -0.125
     - none
   * - 7
     - 6 dB
     - +0.02
     - -40 degrees

Two more sets follow with payloads of 0x00 and of 0xFF bytes, which code to a constant symbol.
Each burst has a random 46-symbol header. On channels 0 to 5 the payload is the longest one at
rate 1/2 in the build, 8 x 255 x I + 6 symbols with I the build's largest interleave depth (8,166
in the small build). For 0x00 the run goes on to the last symbol, while for 0xFF it ends with the
data bytes and random symbols stand in for the parity. These channels sit at the centre and at
both edges of the range, at 10 dB on channels 0 to 2 and at 6 dB on channels 3 to 5. The other
channels carry shorter runs at random offsets and levels. Every channel must stay locked to its
last symbol and meet the limits below apart from the decision errors and the timing error.

The decision errors up to the end of the run are printed against a reference that reads a value
less than 1/8 of the rail amplitude below zero as bit 0, as the testbench reads a soft decision of
0, but they are not limited. A run takes the track gear a few symbols in (After the UW). On
channel 6 of the 0xFF set (seed 11, 6.5 dB) the preamble estimate is 4.8e-4 cycle per symbol off,
and the burst has 57 decision errors against 52 for the reference. Before the switch, when the
recover gear ran its transition detector on the run, the phase walked by about 30 degrees before
the track gear pulled it back, and the burst had 95. The timing loop holds on the run, so
timing is not measured on these sets. The testbench prints the timing error at the last symbol of
each run instead. In the small build it is within 0.16 sample after the 8,166 constant symbols of
the 0x00 set and within 0.15 sample after the 7,136 of the 0xFF set, and in the large build within
0.29 sample after 16,326 symbols and 0.27 sample after 14,272.

A further set, run before the carrier payloads, has the coarse frequency more than a bin off, as
a chain link can leave it (see Preamble frequency estimate), with tracking starting 20 to 50
symbols into the preamble. Channels 0 to 7 are 1.3 and 7.6 bins off noise-free, 1.3 and 5 bins at
10 dB, 2.5 and 6 bins at 6 dB, and 2 and 4 bins at 4 dB at the edge of the range. The other
channels of the large build are 2.5 to 7.6 bins off either way at random offsets and 6 to 16 dB. The set has the checks of the first sets,
including the frequency and phase at the hold.

The last sets check the Es/N0 reading that a ``hdr_fail`` report carries, the one after the 46
header symbols, pooled with the preamble moments. They hold 32 bursts (four sets of 8 channels in the small build, one of 32 in the
large) of 400 data symbols, at 8, 10, 12 and 14 dB in turn and at offsets of up to 0.03 of the
symbol rate. At these offsets the plain moments give the reading, because the equalized ones still
carry the noise of the taps' first updates. One reading over the header scatters by about 0.7 dB,
too much for a tight limit on each burst. The generator therefore also runs the floating-point
receiver's Es/N0 estimator over the header, on samples taken at the true instants and derotated by
the true carrier, pooled with its preamble moments over tracked symbols 16 to 95 at the block's
instants, and the mean of the block's reading minus that reference must be within 0.5 dB. The
preamble sums that the record carries are also read out burst by burst. Where they hold 72
symbols or more, which must be so on three bursts in four, their reading must lie within 1 dB of
the reference's preamble reading. The reference turns by the true carrier and the block by its
loop, whose wander in the pull-in gear lowers the block's reading by up to about 0.9 dB at 8 dB.
The bursts also get the checks of the first set. At seed 11 the small build reads 0.11 dB below the
pooled reference on average (on 7232f0a). With the seeded taps the equalized set reads nearly as well as the plain one
at these offsets, so a broken mean of the plain set (mutant M27) moves the average only to 0.33 dB
below, inside the limit. Every set therefore also checks the readings that the records carry on
moment counts 2 to 4, which come from the plain set alone over one to three symbols: at 6 dB and
above, and noise-free, none may be below 0 dB. They scatter widely but stay far above that, and
with M27 they read -80 to -95 dB. Before the seeded taps the small build read 0.27 dB below the
reference and the mutant 0.88 dB below, and over seeds 1 to 6 the design read 0.18 to 0.34 dB below
and the mutant 0.80 to 0.99 dB below, on the revisions before this one. At seed 5 one burst of
these sets (10 dB) fails the phase check at the hold.

The follow sets run last. Each channel tracks a constant carrier from 8 to 24 symbols into it, and
after tracked symbol 360 that carrier gives way at the minimum guard of 8 symbols to another one
with its own phase, timing and level (0.9 to 1.25 of the first). No UW comes, so the frame sync
stand-in never ends the search. Channels 0 to 3 are noise-free with the next carrier 1, -2, 3 and
-3.75 bins away, channels 4, 5 and 7 are at 10 dB with 2, -3 and -1.5 bins, and channel 6 has a new
phase on the same carrier at 10 dB. The other channels of the large build are 1 to 3.25 bins away
at 10 to 16 dB. The generator runs the floating-point receiver's tracker on the same samples. The
loop frequency after the load and after every follow block (30 points per channel) must be within
0.05 bin of the receiver's, and the last one within 0.25 bin of the new carrier. A record must
carry a preamble reference seed exactly where the receiver takes one, after each clean follow
block, and its angle must be within 1 degree of the receiver's block angle.

The second follow set (``follow_cases_``) has the cases that a clean test on whole blocks against
the tracked level failed. In channels 0 to 3 the guard starts 3 or 6 symbols before a block, so a
block holds guard symbols and the next burst's own phase, with the next carrier 2.5 and -2.5 bins
away noise-free and -3 and 1.5 bins at 10 dB. In channels 4 to 7 the next burst is 10 dB stronger
(16 dB in channel 7), 0, 1 and -2 bins away, and runs from its 256 preamble symbols into its UW
and random data. The large build repeats these roles on its other channels. The checks are those
of the first set.

The third follow set (``follow_early_``) covers the early start. The tracked carrier turns to 40
random symbols at tracked symbol 70, so the last preamble block holds data and the estimate is not
loaded, and after the guard the next carrier comes 1 to 3 bins away. The frame sync stand-in shows
a data block from symbol 112, 128 or 144, and the loop must follow from the next block start and
reach the next carrier before symbol 305. One channel sees no data block and one loads the
estimate (its carrier runs to symbol 100), and both wait for symbol 305. The checks are those of
the first set. Without the load, the frequency at symbol 98 and at every point after it is the
one that the pull-in and settle gears left, so this set also compares those gears with the
receiver's. Their result depends on the NCO phase at symbol 0, through the quadrant turn, and on
the amplitude that normalizes each error (Timing, Carrier). On 415596a the receiver still
advanced its NCO on symbol 0 and normalized by an amplitude that included the symbol itself, and
``make unit-demod BUILD=large SEED=11`` failed there because channel 25 (noise-free) ended the
settle gear 0.058 bin from the block, beyond the limit of 0.05. Channel 6 (10 dB) was 0.023 bin
off.

.. list-table::
   :header-rows: 1

   * - Set and build, seed 11
     - Worst frequency from the receiver
     - Last frequency from the new carrier
     - Seeds, worst angle from the receiver
   * - ``follow_``, small
     - 0.0005 bin
     - 0.071 bin
     - 232, 0.05 degrees
   * - ``follow_``, large
     - 0.0009 bin
     - 0.094 bin
     - 928, 0.08 degrees
   * - ``follow_cases_``, small
     - 0.0010 bin
     - 0.092 bin
     - 194, 0.08 degrees
   * - ``follow_cases_``, large
     - 0.0009 bin
     - 0.070 bin
     - 781, 0.09 degrees
   * - ``follow_early_``, small
     - 0.0003 bin
     - 0.051 bin
     - 172, 0.04 degrees
   * - ``follow_early_``, large
     - 0.0029 bin
     - 0.104 bin
     - 688, 0.10 degrees

The figures are from ``make unit-demod BUILD=small SEED=11`` and ``make unit-demod BUILD=large
SEED=11`` on 27f54b1, whose RTL and receiver are those of this revision. The largest, channel 27 of
the large build's third set, comes from one symbol of the pull-in gear (symbol 40) whose amplitude
(2A with the CORDIC gain) lies within 0.02 % of a power of two, 2047.8 LSB in the block against
2048.1 in the receiver. The block normalizes that error with one shift less and takes twice the
receiver's step there.

The block takes the magnitude test at 0.626 of the magnitude sum and the receiver at 0.625, the
floor at 0.248 and 0.25 of the nominal level, and the 5/8 level tests on levels of a few hundred
LSBs, so a test near its threshold can part the two. A guard 3 symbols into a half, for example,
leaves the block's smaller level at 0.623 of the larger. The generator therefore runs each follow
channel through the receiver and draws new timing offsets and phase for the next carrier, up to
ten times, while a deciding test lies within 3 % of its threshold.

A third set, run on its own with ``+late_detection`` on the simulator command line, moves the
detection point late into the preamble, at 6 dB and the edge of the range. Here the frame sync
stand-in turns the NCO by the mean phase error over the UW, as frame sync does with the rotation
and residual angle of its correlation. Where the load was skipped it also applies the UW frequency
estimate of frame sync, with the mean error over the first 32 UW symbols in place of the
first-half angle. On the other channels of the large build the detection point
is random between the preamble start and 110 symbols into it, at 6 to 12 dB and offsets of 0.1 to
0.125 of the symbol rate.

.. list-table::
   :header-rows: 1

   * - Channel of the third set
     - Detection, symbols after the preamble start
     - Offset
     - Last block
   * - 0, 1
     - 0
     - +0.125, -0.125
     - preamble
   * - 2, 3
     - 30
     - +0.125, -0.125
     - 7 UW symbols at its end
   * - 4, 5
     - 60
     - +0.125, -0.125
     - UW symbols 21 to 36
   * - 6, 7
     - 100
     - +0.125, -0.125
     - none, the UW is found at symbol 84

.. list-table::
   :header-rows: 1

   * - Check
     - Limit
   * - Decision errors after the UW (after the entry gear on a channel with a kick)
     - 1.5 times those of a NumPy receiver with the true timing and carrier over the same symbols,
       plus 8
   * - Lock
     - no drop on signal, down within 200 symbols after the carrier stops
   * - Timing RMS error from the 64th data symbol
     - 0.15 sample
   * - Final frequency (coarse plus loop)
     - 0.002 cycle per symbol
   * - Es/N0 at the last symbol
     - 1.5 dB up to 20 dB, at least 18 dB above
   * - Frequency at the hold (after the load, only where the last block lies on the preamble)
     - four standard deviations of the estimate at the burst's Es/N0, plus 1e-5 cycle per symbol
   * - Phase at the hold
     - four standard deviations, plus 0.002 cycle
   * - Phase after a kick or after a UW found before symbol 97, mean over data symbols 64 to 191
     - 10 degrees
   * - Channel 0 records alone and interleaved
     - identical apart from the stand-ins' own fields
   * - Frequency at the UW (third set)
     - 0.5 % of the symbol rate
   * - Phase at the UW (third set), from the nearest quarter cycle
     - 45 degrees

The late-detection run is started with::

  make unit-demod BUILD=small SEED=11 \
    SIM_ARGS="+verilator+rand+reset+2 +verilator+seed+11 +seed=11 +late_detection"

and passes. The testbench prints the phase and frequency error after the frame sync preset and
at the ends of the entry and recover gears. The channels with detection at 0 and 30 symbols get
the load (the last block of the latter ends with 7 UW symbols and still passes the clean test)
and keep their frequency through the entry gear as before. On the others the stand-in's UW
estimate takes the frequency error out exactly, because it works from the true carrier, so the
table shows the loop's own behaviour after an ideal step.

.. list-table::
   :header-rows: 1

   * - Channel
     - D (symbols)
     - Frequency error at the UW (cycle per symbol)
     - Walk from the hold to the UW end
     - After the preset
     - After the entry gear
     - After the recover gear
     - Mean phase error, data symbols 64 to 191
   * - 4
     - 60
     - 1.44e-3
     - 31.6 degrees
     - 0.7 degrees, 0
     - -2.6 degrees, 0
     - -2.5 degrees, -3.9e-5
     - not checked (UW after symbol 97)
   * - 5
     - 60
     - -4.45e-4
     - -9.1 degrees
     - -0.1 degrees, 0
     - -0.8 degrees, 0
     - 4.6 degrees, 3.0e-5
     - not checked (UW after symbol 97)
   * - 6
     - 100
     - 2.07e-3
     - 43.2 degrees
     - 1.1 degrees, 0
     - 6.9 degrees, 0
     - -7.5 degrees, -2.6e-4
     - 5.5 degrees
   * - 7
     - 100
     - -1.98e-3
     - -41.4 degrees
     - -0.7 degrees, 0
     - -9.6 degrees, 0
     - -8.7 degrees, 4.1e-5
     - 4.6 degrees

Before the UW estimate, channels 6 and 7 started the header 25.3 and -23.9 degrees off with their
whole frequency error and passed the phase check with little margin (9.9 and 8.2 degrees). The
large build has not been rerun with ``+late_detection`` since the UW estimate went in.

A fourth set, run with ``+late_sweep``, covers the detection points of the Tracking section of
the Interface page. It has 64 bursts at 0.125 of the symbol rate, noise-free and at 10 dB, with
detection at 0, 8, 16, 24, 32, 40, 50, 60, 70, 80, 90, 100, 105, 110, 115 and 119 symbols into
the preamble, at both edges of the range and with the FFT residual of 0.3 bin of either sign. It
applies the checks of the third set except the Es/N0 reading, which has its own sweep at the edge
of the range. It is started with::

  make unit-demod BUILD=small SEED=11 \
    SIM_ARGS="+verilator+rand+reset+2 +verilator+seed+11 +seed=11 +late_sweep"

Every burst passes. The noise-free bursts make no decision error. At 10 dB the bursts make up to
15 errors, which is also the closest to its limit (16, the reference receiver makes 5 on that
burst). The largest mean phase error over data symbols 64 to 191 is 5.5 degrees. The frequency
error at the UW reaches 0.0024 cycle per symbol, and the phase walk from the hold to the end of
the UW reaches 50.0 degrees. After the preset the phase is within 10.2 degrees and the frequency
within 1.5e-3 cycle per symbol. The largest errors are at 115 and 119 symbols, where the loop
still moves on the first UW chips and the UW estimate takes out only part of that ramp.

The large build draws its 64 bursts differently, and every burst passes there too, with no error
noise-free and at most 11 at 10 dB, the closest 8 against a limit of 11. The largest mean phase
error over data symbols 64 to 191 is 7.8 degrees, the phase walk reaches 48.7 degrees, and after
the preset the phase is within 9.2 degrees and the frequency within 1.75e-3 cycle per symbol.
Before the UW estimate one 10 dB burst with detection 119 symbols into the preamble failed here
with 28 decision errors against its limit of 16. At that detection point the UW starts on the
second tracked symbol, so its first 15 chips pass through the phase gear, which still uses the
preamble symbols and moves the phase at random before the data score starts at symbol 16. That
burst used to start the header 38 degrees off with 0.0023 cycle per symbol. It now starts it
-9.2 degrees off with -1.75e-3 cycle per symbol, because the phase ramp on the first UW chips
biases the estimate, and it makes 9 errors (the reference receiver makes 5). The large build's
sweep is started like the small one, with ``BUILD=large``. ``make test`` runs both sweeps
(``make late-sweep``).

``make unit-demod BUILD=small SEED=11`` passes, and so does the large build. In the coarse set of
the small build the noise-free channel 7.6 bins off ends the hold 1.8e-7 cycle per symbol and 0.0
degrees off, the 10 dB channel 5 bins off 5.0e-6 and 1.1 degrees, the 6 dB channel 6 bins off
4.6e-4 and 2.7 degrees, and the 4 dB channel 4 bins off at the edge of the range 2.2e-4 and 9.7
degrees, all within the test's limits. In the large build the worst channel of the coarse set is 3.3
standard deviations off in frequency and 3.2 in phase. The RTL with six 16-symbol blocks failed the
frequency and phase at the hold on the channels 7.6, 5 and 6 bins off.
At 4 dB the error count sits 10 to 20 % above the reference receiver's and the Es/N0 estimate reads
about 1 dB high. In the second set the noise-free channels at the edge of the range read 28.75 and 31 dB and the
24 dB channel reads 22.5 dB, where the plain moments alone read 12.3 to 12.8 dB. The 6 dB
channels at the edge read 5.75 to 6.75 dB. In the large build, on revision 11fabef, the 24 random
channels of the second set (6 to 16 dB) read between 1.25 dB below and 0.5 dB above their Es/N0.
