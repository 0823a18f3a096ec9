Frame sync
==========

Frame sync (``sw_frame_sync``) is the last stage of the demodulator pipeline. It takes one symbol
record of one channel at a time from carrier recovery and retires it exactly 24 cycles later as
one write-back to the context store, so write-backs come in the order of the records. While a
channel searches for its unique word (UW), the record feeds a soft correlator. Once the UW is
found we stamp the time of arrival (TOA), turn the carrier and timing to the UW, write the header
and payload decisions to the soft ring, check the header when its decoding comes back and end the
burst after its payload. Records arrive at most one per 8 cycles, and the pipeline is built so
that every step of a record fits in the 8 cycles before the next record needs the same hardware.

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``symbol``
     - ``sw_symbol_if.sink``
     - Symbol records from carrier recovery
   * - ``writeback``
     - ``sw_writeback_if.source``
     - Context, mode, next fetch and wait flags of the retired symbol
   * - ``soft_ring``
     - ``sw_soft_if.writer``
     - Header and payload decisions
   * - ``post``
     - ``sw_post_if.source``
     - Header jobs, payload bursts, markers and aborts
   * - ``header``
     - ``sw_header_if.user``
     - Decoded header bits, taken once per header job
   * - ``descriptor``
     - ``sw_descriptor_if.user``
     - Slot allocation at the UW and the report fields at the end of the burst
   * - ``events``
     - ``sw_event_if.source``
     - ``EventUwMiss``

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``sw_fsync_pkg``
     - Frame sync context (``fsync_ctx_t``), window geometry, search limits
   * - ``sw_frame_sync``
     - Record pipeline, visit outcome, posts, descriptor, header take, write-back
   * - ``sw_uw_correlator``
     - Level, 6-bit quantizer, UW window RAMs, the correlation sums and their first halves
   * - ``sw_uw_peak``
     - Strongest metric, peak confirmation, derotated parabola, ratio and bias table, the
       candidate's first-half metrics
   * - ``sw_uw_angle``
     - Vectoring CORDIC for the residual carrier angle, used twice
   * - ``sw_uw_timing``
     - TOA, timing preset, carrier phase turn, residual angle and UW frequency step
   * - ``sw_uw_reference``
     - Preamble reference beside the carrier loop and the reported UW rotation
   * - ``sw_fsync_header``
     - CRC-8, field ranges, payload length
   * - ``sw_multiplier`` (common)
     - Signed multiply over two registered stages

UW search
---------

A channel searches while its context is in ``FsPreamble``. Each record carries five derotated
interpolants at tau-1 to tau+3 samples. We use them as four timing phases one sample apart. Phase
*p* (0 to 3) has its I rail at tau+p-2 and its Q rail half a symbol later, and phase 0 takes its I
rail from the previous record (kept as ``carry_soft``). The eight values are scaled to 6 bits
with a step taken from the channel's level, the average of \|I\| + \|Q\| at tau with weight 1/16.
The level follows the first 96 symbols of tracking (up to the carrier freeze point) and is held
after that, until a step of the carrier follow restarts the demodulator's amplitude. A record with
``level_restart`` set makes the level that amplitude without its four fraction bits from the next
visit on, so a search that holds past its last candidate takes its threshold from the carrier it
followed last, for example the preamble of a weaker next burst behind a carrier payload. On a
preamble at 45 degrees both measure the same sum of two rails, and the follow's level does not
depend on the carrier's phase. Both rails are read at tau, not Q half a symbol later as the
demodulator's amplitude is, so that modulated symbols put one rail on its chip and the other between
chips at every rotation. With Q at its own instant, data turned by 90 or 270 degrees has both rails
between chips, and a search that tracks such data learns a level near 0.6 of a carrier's. The
threshold below then sits near a third of the UW peak, and the UW correlation of the data can reach
it. Scaling by 2 or 3 and a shift puts the symbol amplitude between 12 and 18 steps, with saturation
at +/-31. The window used 4 bits until we found that its rounding gave most of the TOA error of
bursts without noise, where nothing dithers it (see Verification). In the large build the 6-bit
words need no more macros than 5-bit ones would, three 128x64 macros per phase.

The window keeps the last 64 symbols of every phase in four single-port RAMs, one per phase,
each ``4 NumChannels`` words of 192 bits (16 symbols of 12 bits). Position *s* mod 64 holds symbol
*s*. A record reads the four words of its channel, oldest word last, and writes that word back with
the new symbol in place of the oldest one, so one record uses the RAM for five cycles. Instead of
shifting the data we rotate the UW pattern to the window position. In the first 64 symbols of a
burst the reads return words the burst has not written yet, which is harmless because no
candidate is taken before symbol 64, so the RAMs need no reset.

Per phase the correlator correlates 64 symbols of each rail with the UW's I and Q bits. The
symbol alignment uses symbols *n*-63 to *n* on both rails and forms C_I + C_Q. The half-symbol
alignment pairs the Q rail of *n*-64 to *n*-1 with the UW's I bits and the I rail of *n*-63 to *n*
with its Q bits and forms C_Q - C_I. The oldest symbol still in the RAM is read before it is
overwritten, which gives the extra Q value. Both rails of a metric go into one running sum. The 32
terms of a word are added in groups of eight at t = 2 to 5 and into the running sum one cycle
later, so the last word lands in the metric registers at t = 6 and the metrics are ready at t = 7.

For the carrier angle and for a TOA that does not depend on it we also need a quadrature
metric Y for each in-phase metric M, the sum of the other rail at the same instants. Write
I_p[s] and Q_p[s] for the window values of symbol *s* at phase *p*, and a_k, b_k (+1 or -1)
for the I and Q bits of UW symbol k. The Q value at the I instant of phase *p* is Q_{p-2}[s],
and the I value at the Q instant is I_{p+2}[s]. A phase index below 0 or above 3 wraps into
the neighbouring symbol, so Q_{-1}[s] is Q_3[s-1] and I_5[s] is I_1[s+1]. With k running from
0 to 63:

* symbol alignment: M = sum a_k I_p[n-63+k] + b_k Q_p[n-63+k] and
  Y = sum a_k Q_{p-2}[n-63+k] - b_k I_{p+2}[n-63+k]
* half-symbol alignment: M = sum a_k Q_p[n-64+k] - b_k I_p[n-63+k] and
  Y = -sum (a_k I_{p+2}[n-64+k] + b_k Q_{p-2}[n-63+k])

In both cases M + jY is the sum over the 128 UW chips of conj(d) z, where z is the received
complex value at the chip's instant and d is the chip as it would arrive under the alignment's
rotation (the I chip a_k on the real axis and the Q chip b_k on the imaginary axis at rotation
0, both turned by a quarter cycle at rotation 1). A burst with a residual carrier angle theta
after the rotation arrives as exp(j theta) d, so M + jY is close to 128 A exp(j theta). At the
correct timing the cross-rail terms of OQPSK cancel in pairs, because chip *h* sees chip *h'*
of the other rail through the same pulse value as *h'* sees *h*, with the opposite sign. Only
the chips next to the preamble and the header are left unpaired. Without noise the unit test
sees them move the angle by at most 2.8 degrees.

No extra sums are needed, because the Y sums are in-phase metrics of the other alignment half a
symbol away. Number the metrics of visit *n* by u = 4n + p, which counts their I instants in
samples. Then Y of the symbol alignment at u is the half-symbol M at u + 2, and Y of the
half-symbol alignment at u is minus the symbol M at u - 2. The context keeps the symbol
metrics of the 7 offsets before the visit's u = 4n and the half-symbol metrics of the 5 offsets
before it (``symbol_history``, ``half_history``). Together with the metrics of the confirming
visit this covers M and Y of the previous visit's candidate and both its neighbours, whatever
its phase and alignment.

Of the eight metrics of a visit the strongest magnitude becomes the channel's candidate, ties
going to the symbol alignment and the lower phase. The candidate of visit *n*-1 is confirmed at
visit *n* when its magnitude is at least the threshold and larger than every metric of visit *n*.
The threshold is half the noise-free in-phase peak, 64 times the scaled amplitude. We keep the
candidate choice and the confirmation on \|M\| alone. A residual angle of up to 45 degrees
lowers \|M\| by at most 3 dB, and the next rotation takes over beyond 45 degrees. Candidates are
taken from visits 64 to 311 after the start of tracking, which puts the last possible UW end near
D + 448 symbols. A visit 312 that confirms nothing ends the search with ``EventUwMiss``, mode
search and ``rearm_wait``, and acquisition then goes on with the detector state of the link.

The limit is set for the earliest link of a chain that can pass. After a failed burst of unknown
length the channel runs a chain of failed peak tests 136 symbols apart, and a link whose FFT
window ends only 16 symbols into a preamble much stronger than what came before can pass. Its UW
then ends up to about D + 439 symbols, so with room up to D + 448 such a link decodes the burst.

The sign and alignment give the rotation by which the preset turns the carrier. It is taken
against the NCO, so a burst whose residual angle is near 45 degrees can come out at either
neighbouring rotation, with the residual angle carrying the rest. The preset and the timing are
the same either way, since the half-symbol metric at u + 2 is the symbol metric at u turned by a
quarter cycle. The rotation r in the report is taken against the preamble instead (see Reported
rotation).

.. list-table::
   :header-rows: 1

   * - Alignment
     - Sign
     - Rotation
     - UW end
   * - symbol
     - positive
     - 0
     - tau + p - 2
   * - half-symbol
     - positive
     - 1 (90 degrees)
     - tau + p - 4
   * - symbol
     - negative
     - 2 (180 degrees)
     - tau + p - 2
   * - half-symbol
     - negative
     - 3 (270 degrees)
     - tau + p - 4

Here tau is the candidate visit's own tau. We keep the cursor 5 samples behind the fetch while
searching (``fetch_offset`` 5), because the first header symbol can start up to 5 samples before
the confirming record's first sample and the fetch can only move forward from the cursor.

Early UW miss
-------------

A link can pass its peak test on a run of 0x00 or 0xFF bytes inside a failed payload, because
those bytes code to a constant carrier, and so can a payload that is a carrier to its end. Left
alone, its search would run to the limit and through the next burst's preamble. We therefore
classify the tracked blocks and end the search once it has clearly tracked modulated data, or
tracked data and then a carrier again. While a carrier lasts past the last candidate, we keep
the search going instead, because that carrier may be the next preamble and its UW may follow.

The test uses the soft decisions s_I and s_Q of each record (-7 to 7, the values that go to the
soft ring after the UW). The tracked symbols fall into blocks of 16 (block b holds symbols 16b to
16b + 15). Over a block we sum s_I into S_I, s_Q into S_Q and \|s_I\| + \|s_Q\| into M. With
A = \|S_I\| + \|S_Q\|, the block is a data block when 2 A < M and a carrier block when
4 A >= 3 M with M > 0. The run of data blocks counts up on a data block and clears on a carrier
block, so a block that is neither, such as an unbalanced stretch of coded data, does not restart
it. A second count, ``quiet``, counts non-data blocks in a row up to three, ``quiet_carrier``
notes a carrier block among them, and ``data_seen`` counts data blocks up to two. The visit leaves
exactly as a miss at the limit does, with ``EventUwMiss`` and ``rearm_wait`` and the cursor on
the sample where the next symbol would have been fetched, on the last symbol of a sixth data
block in the run or, once two data blocks have been seen, of a third quiet block or of a second
one when ``quiet_carrier`` is set. A candidate confirmed on that same visit wins, and the UW is
found. The earliest early miss is on symbol 63.

The demodulator marks the record of symbol 49 with ``early_load`` when the loop takes the early
frequency there. If ``quiet_carrier`` is clear on that record, we clear ``data_seen``. A link
whose coarse frequency is 5 bins or more off reads its first preamble blocks as data, because the
point turns by more than half a cycle per block, and its first blocks after the load as carrier
blocks. A search that kept those data blocks would end on symbol 79 and leave the burst to the
next link. A carrier block before the load shows that the loop was already near a carrier, so the
data blocks before it were data and are kept.

A carrier gives nearly the same pair of decisions on every symbol, so A stays close to M whatever
angle the loop holds it at. A count of sign changes of the hard decisions would depend on that
angle. A preamble held 45 degrees off the preamble point puts one rail on noise around zero, and at
2 dB the chatter on that rail makes some of its blocks look like data to such a count. The sums see
the same block as a carrier on the other rail, with A near M. Random data gives sums near zero. So
does the UW at its own timing, where every 16-symbol span has A of at most 10 in units of one symbol
against an M of 32. Before the UW, though, the timing steps four samples per symbol from D, so a
search can read the UW up to half a symbol off its chips and turned by the residual frequency of the
loop, and then a UW block can read as neither. That is why a pair of neither blocks after two data
blocks does not end the search. ``dv/unit/fsync/uw_blocks.py`` takes every UW pattern and rotation,
timing offsets of -1/2 to 1/2 symbol, residual frequencies and phases and level scales of 0.4 to
1.2, noise-free. Below 0.01 cycle per symbol a block inside the UW reaches an A/M of at most 0.63,
and no such block reaches 3/4 below 0.046 cycle per symbol, far beyond what the loop leaves. A block
that begins before the UW reads as data only if it holds at least two UW chips, so two data blocks
and three quiet blocks end on UW symbol 65 or later, and the UW, confirmed on UW symbol 64 or 65,
wins. After a tracked preamble a UW and its confirming symbol therefore complete neither a sixth
data block nor the second case. At 2 dB about one preamble block in ten reads as neither kind in the
floating-point receiver, which is why such blocks leave the run alone.

Past the last candidate (symbol 311) the search holds while ``since_carrier``, the number of
symbols since the last carrier block ended, is at most 112. A UW begins at most 16 symbols after
the last full preamble block and its last symbol comes 64 symbols later, and we allow one more
block for a preamble block that reads as neither, so a UW that follows a tracked carrier is always
a candidate before the hold lapses. While the search holds, the peak unit keeps its candidates
past symbol 311, and the search ends on the first visit from symbol 312 on that no longer holds.
The count saturates at 127 and starts saturated, so a search that has seen no carrier block never
holds. A UW confirmed on a visit past symbol 312 belongs to a preamble that began after tracking
did, so whatever the loop loaded at D + 928 came from another carrier. For that visit
``preamble_loaded`` is low, which sends the UW timing unit down the path of a late detection,
and the write-back clears ``loaded`` in the carrier context, so the
demodulator follows the header with the late gains. The hold also lapses at tracked symbol 32,767, which keeps ``symbol_count`` from wrapping
under a carrier that never ends.

The search view of ``progress`` in the frame sync context holds S_I and S_Q in 8 bits each (-112 to
112), M in 8 bits (0 to 224) and the run of data blocks in 3 bits, 27 bits in all, beside the
preamble reference of the reported rotation (21 bits, see Reported rotation). Its payload view holds
the payload count ``remaining`` and the report frequency ``freq_hz``. Both are written on the visit
that posts the payload and read only from then on, because a ``hdr_fail`` report and a truncation
before the payload take the frequency of their own record. The two views share 48 bits of the
context. ``data_seen``, ``quiet``, ``quiet_carrier`` and ``since_carrier`` (2, 2, 1 and 7 bits) sit
in the context beside them in ``blocks``. The block position is the low four bits of
``symbol_count``, which equals the tracked symbol number while the channel searches. The record's
decisions are there from t = 0, so we add them to the sums at t = 0. At t = 1 a block end compares
and clears the sums, updates the counts and sets ``data_run`` in the record, which keeps the adds
and the compare in separate cycles. The outcome at t = 19 adds ``data_run`` to the miss condition
and takes the hold from the record's ``since_carrier``, and only a search visit that goes on writes
the sums and counts back. The sums rely on decisions of -7 to 7, and the checker asserts that a
search never sees -8.

TOA and timing preset
---------------------

A residual carrier angle theta leaves the in-phase metric as cos(theta) S(tau) - sin(theta)
X(tau), where S is the pulse-shaped autocorrelation and X the cross-rail term. X is zero at the
correct timing but has a slope there, so a parabola through M alone is pulled to one side in
proportion to tan(theta), by an amount that depends on the pattern. We therefore fit the
parabola to the real part of each neighbour's complex metric against the candidate's,

  S_j = M_0 M_j + Y_0 Y_j,

which is \|P_0\| \|P_j\| times the cosine of their angle difference and no longer depends on
theta. The sign of the peak cancels in each product, so the metrics go in as computed. The six
products run through two-stage multipliers at t = 7 to 9 and keep their bits from 2^10 up.

On confirmation the fine offset d = (S+ - S-) / 2(2 S0 - S- - S+) comes from the candidate (S0)
and its neighbours one phase either side in the same alignment. The lower neighbour of phase 0
is phase 3 of the visit before, the upper neighbour of phase 3 is phase 0 of the confirming
visit. The divider gives \|d\| as 6 quotient bits in 1/64 sample, limited to just under one
sample, because near 45 degrees the strongest \|M\| can sit a phase away from the peak of S.
The offset in 1/256 sample is then 4q + 2 plus a table entry taken at q/4, which removes the
bias of a parabola through a raised cosine (roll-off 0.35) sampled at T/4.

.. list-table::
   :header-rows: 1

   * - q/4
     - 0
     - 1 to 2
     - 3 to 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - Bias (1/256 sample)
     - 0
     - 1
     - 2
     - 1
     - 0
     - -1
     - -2
     - -4
     - -6
     - -9
     - -12
     - -16
     - -20

For example a candidate on phase 2 of the symbol alignment with S- = 300, S0 = 480 and
S+ = 420 (after scaling) gives d = 0.25 samples (q = 16, offset 68/256 with the bias), so the
UW ends about a quarter sample after the candidate's tau.

The TOA is that instant times 16, rounded, in the channel's sample count. The first header symbol
is fetched one symbol later. The confirming write-back sets ``timing.mu`` and the step (advance,
``fetch_offset`` 0, need 8) for that instant, adds the rotation in quarter cycles and the
residual angle to ``carrier.phase`` and also turns the phase by the loop frequency times the
distance between the new fetch and the nominal one, (``init.coarse_freq`` + ``carrier.freq``) x
move / 4 symbols. A burst without the preamble estimate also gets the UW frequency step (see UW
frequency estimate). It then allocates the channel's next descriptor slot and sets ``uw_found``.

UW phase estimate
-----------------

The residual angle theta = atan2(Y_0, M_0) of the candidate comes from a vectoring CORDIC of 12
pipelined iterations (``sw_uw_angle``), after M_0 and Y_0 are negated for a negative peak.
M_0 is then positive, so theta lies between -90 and +90 degrees and no pre-rotation is needed.
The CORDIC takes every visit's stored candidate at t = 7 and holds its result from t = 20 until
the next visit, and the result is used only on confirmation. The angle is in 2^16 per cycle,
like ``carrier.phase``, and a positive theta means that the burst arrives turned
counter-clockwise against the pattern. The confirming write-back adds theta to ``carrier.phase``
together with the rotation, so the first header symbol is derotated by both. For example a
burst at 180 degrees plus 30 degrees gives a negative symbol-alignment peak with Y/M =
tan(30 degrees) after the sign is taken out, rotation 2 and theta = 5461.

The estimate is the mean phase over the 64 UW symbols, taken at the candidate phase, which is
within 1/8 symbol of the true timing. At Es/N0 = 6 dB the unit test measures an RMS error of
about 2.5 degrees at the first header symbol, and no more than 8.3 degrees in bursts that
reach the UW 30 or 40 degrees off (see Verification).

UW frequency estimate
---------------------

A burst that missed the preamble estimate (``carrier.loaded`` clear) reaches the UW with the
frequency its loop found before the hold, which can be up to the FFT's residual of 0.0023 cycle
per symbol off. The loop holds over the UW, so the NCO runs at a fixed frequency there and the
phase error grows linearly across it. The residual angle theta is the error at the middle of the
UW, and without a further step the header would start with the walk from there to the first
header symbol on top (up to about 30 degrees). We therefore measure that walk from the UW itself.

The correlator also forms every metric over the first half of the UW alone (UW symbols 0 to 31,
both rails, with the same terms as the whole metric). The candidate's first-half pair M_1 + jY_1
goes through a second vectoring CORDIC (``sw_uw_angle``, the same design) beside the one for
M_0 + jY_0, with the same orientation for the sign of the peak, and gives phi_1. The halves have
centres 32 symbols apart. Since M_0 + jY_0 is the sum of both halves, theta lies halfway between
phi_1 and the second half's angle, so the phase moves by 2e over the 32 symbols, with

  e = theta - phi_1

in 2\ :sup:`-16` cycle, taken modulo one cycle. The frequency error is then 2e / 32 cycle per
symbol, which is 16 e in the 2\ :sup:`-24` cycle per symbol of ``carrier.freq``, and the first
header symbol lies 32.5 symbols after the middle of the UW. When ``carrier.loaded`` is clear in
the confirming record, the write-back therefore does two more things than usual:

* It adds 2e - floor(2e / 64) to ``carrier.phase`` on top of the rotation, theta and the move
  term. That is the walk of 31.5/32 x 2e from the middle of the UW to the confirming symbol.
* It adds 16 e to ``carrier.freq``. The next record advances the NCO by one symbol of the new
  total frequency, which supplies the last symbol of the walk.

A burst with the preamble estimate keeps theta alone and its frequency. Its error at the UW is
already small (2.9e-4 cycle per symbol at 4 dB, 3.4 degrees of walk), and the estimate from the
UW is noisier than that. Each half is a sum over 32 symbols, so its phase has a standard
deviation of 0.0828 rad at 4 dB at the edge of the range, as for one preamble block, and e has
one of 0.0586 rad. The frequency error after the step then has a standard deviation of 5.8e-4
cycle per symbol, and the phase at the first header symbol, which is close to 1.5 phi_2 - 0.5
phi_1, one of 0.13 rad (7.6 degrees). Both are well inside what the entry gear takes out.

For example, a noise-free burst 0.002 cycle per symbol off reaches the UW with the error growing
by 0.72 degrees per symbol. The first half reads 11.5 degrees less than theta, so e is 2097 and
the step adds 4129 (22.7 degrees) to the phase and 33,552 (0.0020 cycle per symbol) to the
frequency.

The estimate has a bias of its own that does not depend on the carrier. Over the whole UW the
cross-rail terms of OQPSK cancel in pairs at the correct timing, but the pairs next to the middle
of the UW are split between the halves, and at the candidate's timing offset (up to an eighth of
a symbol) the pairs no longer cancel exactly. A noise-free model of the four patterns at rotation
0 puts the walk 2e up to 7.8 degrees off at an eighth of a symbol (pattern 0) and 3.2 degrees off
at the exact timing (pattern 2). That is up to 6.8e-4 cycle per symbol of frequency, which the
entry and recover gears take out. It is one more reason to leave bursts with the preamble
estimate alone.

The angle difference uses the whole metric and the first half rather than the two halves, so no
subtraction of metrics sits in front of the CORDICs. The two readings agree when both halves have
the same magnitude, and noise makes them differ by a few percent of e. The first-half CORDIC needs
M_1 at least 0, which holds because theta stays within about 50 degrees of the chosen rotation
and phi_1 lies within e of theta.

Where the loop still moved on the first UW chips (detection more than 104 symbols into the
preamble, see the demodulator page) the phase jumps early in the first half and then runs
straight. The estimate then absorbs most of the jump, because theta and phi_1 both see it and the
second half sees all of it.

The first-half metrics of the candidate are kept from its visit to the confirming one like the
whole metrics. The context keeps the candidate's M_1 (``first_m``), its Y_1 where that is already
known (``first_y``), and the first-half symbol metrics of phases 2 and 3 of the visit before
(``first_history``), which are Y_1 of a half-symbol candidate at phase 0 or 1. The Y_1 of a
symbol-alignment candidate at phase 2 or 3 is the half-symbol first-half metric of the confirming
visit at phase p - 2, taken at t = 7 like the whole metric.

We rely on three properties of the demodulator. Before the UW the timing runs at exactly 4
samples per symbol, so the candidate's tau is the confirming tau minus 4 samples. The stored
``carrier.phase`` is advanced by one symbol of frequency at the next record. The derotation
multiplies by exp(-j 2 pi phase), so adding a quarter cycle undoes a 90 degree rotation and
adding theta undoes a residual angle theta.

Reported rotation
-----------------

The report's r gives the rotation of the UW against the preamble's carrier. The peak's rotation
against the NCO is not enough for that. A burst detected 105 symbols or more into its preamble
has its first UW chips in the carrier loop's phase gear, which takes them for preamble symbols and
can turn the NCO by up to about 48 degrees before the data score holds it. A burst with the
preamble estimate runs from the load to the UW on the estimate's frequency, and a link that
tracks from 16 symbols into the preamble does so for about 140 symbols, so an error of 6e-4 cycle
per symbol turns the NCO by 30 degrees or more. The peak's rotation against that NCO is then off
by one whenever the turn, the walk across the UW and the residual angle add up past 45 degrees.
We therefore keep the phase of the preamble itself beside the loop, in the NCO's own frame, and
take r against it for every burst.

The reference P is the phase of the preamble carrier against the NCO after the loop update. Every
search record measures the angle a of its point one sample before tau, the first of its five
interpolants, less 45 degrees, with a third vectoring CORDIC (``sw_uw_reference``), and updates P
as follows:

* Tracked symbol 0 sets P to a. Its point is derotated before the quadrant turn and can lie
  anywhere, so it goes into the CORDIC turned by half a cycle when I + Q is negative.
* A later symbol is near when a lies within 45 degrees of P, or within 90 degrees while P still
  holds only the symbol that set it. A near symbol is taken while the score is 4 or less and
  moves P by (a - P) / 2^s, where s is 1 for the second and third symbol taken, 2 up to the
  seventh and 3 from then on.
* The score counts the other symbols like the loop's data score (2 up for a symbol that is not
  near, 1 down for one that is, held between 0 and 15). It starts once a second symbol has been
  taken, so that a noisy symbol 0 cannot shut out the preamble after it.
* From tracked symbol 16 on, an open P that still holds only the symbol that set it is set again
  by a symbol that is not near, as symbol 0 set it. A noisy symbol 0 far from the preamble would
  otherwise keep every later symbol from being near.
* A score of 8 closes P. Its bits then count every eighth symbol, up to 15.
* Every record takes its own loop step off P, the NCO after the update less the phase it was
  derotated with, the whole step while P is open and half of it once P is closed. P thus follows
  what the loop does to the NCO on the preamble, and on the UW chips after the close as far as
  the UW angle sees it.
* A record that carries a seed sets P to the seed less 45 degrees, with count 7, score 0 and P
  open, in place of its own update.
* Beside P we keep a narrow reference N, updated by the same rules from the same angles, except
  that its gate stays at 45 degrees and it takes a near symbol only at a score of 0. N is never
  seeded. A UW found at the first candidate (tracked symbol 64) takes r against N instead of P.

The point is taken a sample early because with the coarse timing up to a sample and a half late
the samples at tau of the last preamble symbol already carry the first UW chip. With the window
118 or 119 symbols into the preamble that symbol is most of what P rests on, and at tau it put P
up to 50 degrees off on noise-free bursts. Inside the preamble the sample before tau gives the same
point.

Only half of a closed reference's step is taken off because the UW angle sees a step through the
chips after it. We walk the angle back to the UW's start as 2 theta_h - theta (see below), which
sees a step on the m-th UW chip with a weight of 3m/64 up to m = 32. P closes within a few chips of
the UW's start, and the loop's steps on the UW come in the phase gear and before the data score
holds it, mostly within the first 32 chips.

Seeds come from two places. The load of the preamble estimate on tracked symbol 97 hands 45
degrees, so P opens at 0 against the NCO that the load has just set, and the preamble symbols up
to the UW then pull it along whatever the estimate's frequency error turns. While a search holds
past its last candidate, every follow block that passes the clean test hands its angle, rounded to
the 13 bits of P, in the record of the symbol after it (symbols 321, 337 and so on) (Demodulator
page, Carrier follow). A UW found past the last candidate follows a preamble of its own, which
need not continue the carrier that the link first tracked. The last clean block before the UW
sets P, and the preamble symbols after it pull P as usual, so r is taken against the preamble in
front of the UW.

UW chips arrive at whole quarter cycles from the preamble, so three in four of them miss P by more
than 45 degrees and close it within a few symbols, and the chips that fall near carry the
preamble's own phase. On confirmation the reported rotation is

  r = round(4 (rotation / 4 + theta - P - 2e)) mod 4

in cycles, with the peak's rotation, the residual angle theta and the half walk e = theta -
theta_h, where theta_h is the angle of the UW's first half. The angle theta holds at the middle of
the UW, and 2e walks it back to the UW's start, where the preamble ended. A reference closed for 9
counts or more (about 70 symbols) ended well before the UW and has walked off with the frequency
error, and the peak's rotation is reported instead. The preset keeps the peak's rotation in every
case, because that is the one that lines the NCO up with the UW.

The gate and the score are set by what goes wrong on a short noisy preamble. A symbol 0 that
noise has put 45 degrees or more off the preamble would leave every later symbol outside a
45-degree gate, so P would rest on that one symbol up to the UW. The 90-degree gate lets the second
symbol in, and after that the two-symbol mean is close enough for the usual gate. A P built from
two or three symbols can also be 30 degrees off, so that many of the next preamble symbols miss the
gate and the score climbs. If only a score of 0 let symbols in, P would freeze and close on the
preamble itself. With the threshold at 4 it keeps taking the near ones and finds its way back. The
same holds for a P that has to follow the carrier on its own after the loop's data score has
stopped the loop on a noisy preamble.

The wide gate has a cost. When the UW starts on tracked symbol 1, symbol 0 is the only preamble
symbol, and the 90-degree gate lets in the first UW chip whenever it lands next to the preamble's
quadrant, which moves P halfway to the wrong grid point. That is the only case in which the
candidate lies on tracked symbol 64, so r is then taken against N. The UW chips that N lets in lie
within 45 degrees of symbol 0, so they sit on the preamble's own quarter-cycle grid and pull N onto
it, which helps when symbol 0 alone lies near the edge of its quadrant.

With few preamble symbols before the UW and much noise, P can still be more than 45 degrees off.
At 4 dB one symbol's phase has a standard deviation of about 26 degrees, and with one or two
preamble symbols a mean over them misses as well. How often that happens is measured in the
floating-point receiver (Verification page, UW rotation of late detections).

For example a burst detected 117 symbols into its preamble starts its UW on tracked symbol 3, so
symbols 0 to 2 set P, say to 0. The first UW chips close P, and the phase gear then turns the NCO
by 40 degrees over chips 2 to 12, so P becomes -20 degrees. The UW, sent with r = 0, sees most of
that turn at its middle (theta = -35 degrees) and little of it at its start (theta - 2e = -12
degrees, so 2e = -23 degrees). Its peak has rotation 0, and r = round((0 - 35 + 20 + 23) / 90)
mod 4 = 0.

P keeps the top 13 bits of a 16-bit phase and takes 21 bits of the search view of ``progress`` with
its count (3 bits), score (4 bits) and closed flag, which fills that view to the 48 bits of the
payload view. The record carries the phase it was derotated with (``phase_tau``) for the loop step,
and the seed in ``seed`` (a valid bit and 13 bits of angle, 2^13 per cycle), which rides in the
early and middle stages to the reference unit and needs no context bits. N takes 21 bits of its own
in the frame sync context (``narrow_reference``), outside ``progress``, whose search view is full.
Both references are updated by one module each (``sw_uw_reference_update``) from the shared angle
and step. The point is turned at t = 0 and its angle is out at t = 13. P and N are updated at
t = 13 to 15 and written back from t = 16 with the rest of the search view. On confirmation the
rotation is formed at t = 19 to 21 from the P (or N) that the visit read, and the write-back stores
it in ``rotation``, from which the descriptor takes it at the end of the burst.

Header and payload
------------------

The 46 records after the UW write their decisions to the soft ring. The 46th posts
``PostHeader`` in the cycle of its soft write and retires with ``wait_header``. The next record
takes the header bits. The CRC-8 (0x07, initial 0xFF, over bits 39:8) and the field ranges of
the specification decide the outcome. A good header posts ``PostBurst`` with the slot, the payload
length and the header one cycle before that record's decision is written as payload symbol 0.
The length is ceil((N + ceil(N / P)) / 2) symbols for N = 8 I (k' + 2t) + 6 input bits and
puncture period P, which equals the specification's count. The division by P is a multiply by a
rounded reciprocal of 2^18 that is exact for every N a header can give.

The frequency for the report is (``init.coarse_freq`` + ``carrier.freq``) x ``sym_rate`` / 2^24,
taken on the record after the header and kept in the context. Every payload record writes its
decision. The write-back before the last symbol lowers ``need`` by one, since the last symbol
needs only its decision interpolants. After the last symbol the descriptor is written with status
``ok`` and the channel returns to search with the cursor on the sample after the one nearest the
Q-rail instant of that symbol (ties go to the later sample).

Failures and flushes
--------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Post
     - Descriptor
     - Write-back
   * - Flush before the UW
     - none
     - none
     - search, ``flush``, ``rearm_wait``
   * - UW miss
     - none
     - none
     - search, ``rearm_wait``, ``EventUwMiss``
   * - CRC or field failure
     - ``PostMarker`` ``hdr_fail``
     - ``hdr_fail``, header as decoded
     - search, ``rearm_wait``
   * - Lock lost or flush in the header
     - ``PostMarker`` ``truncated``
     - ``truncated``, header 0
     - search, ``rearm_wait``, ``flush`` on a flush
   * - Lock lost or flush in the payload
     - ``PostAbort``
     - ``truncated``, header kept
     - search, ``rearm_wait``, ``rearm_known`` with ``rearm_at``, ``flush`` on a flush

A flush can reach a channel that waits for its header result. The burst is reported and its
marker posted at once, as in the table. If the result is not back yet, the write-back keeps the
channel in track in ``FsDrain`` with ``wait_header``, without moving the cursor and without the
flush. The ingest keeps issuing flush records, and the first one that finds the result takes it
and leaves with ``flush`` and ``rearm_wait``. We hold the channel because the Viterbi keeps one
header job per channel and merges a second post into a job still queued. If the next burst could
post its header before the old result was back, the two would come back as one result, and
nothing could tell whose it was.

A burst truncated in its payload carries its length, so acquisition can hold detection off to its
last sample. The write-back gives ``rearm_known`` and ``rearm_at``, the sample after the last one.
With tau the record's instant and r = ``progress.payload.remaining`` (the payload symbols from
this one on, 1 on the last one), it is

   rearm_at = floor(tau) + 4 (r - 1) + 3 + (fraction of tau >= 1/2)

which is the sample that the end step of a complete burst moves the cursor to. The 48-bit add is
split at bit 24 over t = 16 and 17. Every other failure leaves with ``rearm_wait`` alone, which
gives the energy rule.

Pipeline
--------

The record moves through three segment registers of 8 cycles each, and the helpers write their
results into the segment that holds the record at that time. Cycle t counts from the cycle after
``symbol.valid``.

.. list-table::
   :header-rows: 1

   * - t
     - Step
   * - 0 to 6
     - Quantizer, window reads and sums, soft block sums and their compare, header check, frequency
       in Hz, loop step
   * - 0 to 12
     - Preamble point CORDIC
   * - 7 to 9
     - Strongest metric, candidate and neighbours from the history, products, confirmation
   * - 10
     - Parabola terms, divider start
   * - 11 to 18
     - Divider, CORDIC up to t = 19
   * - 13 to 15
     - Preamble reference update
   * - 19 to 22
     - TOA, timing preset, phase turn and angle, outcome, reported rotation
   * - 21
     - ``PostBurst``
   * - 22
     - Soft symbol, other posts, descriptor, slot allocation, header take, event
   * - 23
     - Write-back

Only the rotation of a visit in ``FsPreamble`` is kept. The peak logic decides on every visit,
and the first header visit could otherwise confirm the stale candidate left by the UW visit and
overwrite the rotation.

Verification
------------

``make unit-fsync`` runs ``dv/unit/fsync``. ``gen.py`` builds bursts in NumPy (raised-cosine
OQPSK at 4 samples per symbol, random timing, rotation, amplitude and frequency, AWGN through the
matched filter) with the expected TOA, payload length, header and frequency from the
specification. The testbench models an ideal demodulator (cubic interpolation, exact frequency,
no loops), the ingest cursor, the header decoder and the descriptor store. It checks every report
field, the posts and soft symbols, the end cursor, the hdr_fail, truncation, flush, discard and
UW miss cases, that two channels with the same samples give the same TOA, and the TOA RMS error at
6 and 10 dB against 1.5 times the MCRB. The bound checker ``sw_fsync_chk`` asserts the 24-cycle
retirement, the record spacing, one symbol in flight per channel, one descriptor write per
allocated slot, the order of posts and soft writes, that the parabola ratio handed to the
divider is below one, and that a channel never posts a header while its last header job is out
and never leaves a burst with one out. It also keeps its own block sums of the search, wide
enough never to wrap, and asserts that a search ends before the limit exactly when they complete
a sixth data block, that the sums written back match its own and that the run written back stays
below six. The bench keeps its own average of \|I\| + \|Q\| at tau of the records it drives and
checks the window level written back on every search symbol against it. The unit keeps the level
in whole units with a step of 1/16 of the difference, which can leave it up to 15 short, so the
limit is 16. The held-header case flushes a burst in ``FsWaitHead`` and returns its header
result only after 4000 cycles per channel, well after the same channel's next burst would have
posted its own header.

Six groups of bursts check the early UW miss. The bench applies the rule to the soft decisions
it drives, so the expected symbol does not come from the unit. ``gen.py`` draws the data of these
bursts until every block of it passes the rule with 0.65 M in place of M, so that the soft values
of 3 and 4 that the bench makes of a sent symbol still give data blocks.

* Four carriers turn into random data, whose rails change sign with probability 0.7, from tracked
  symbol 0, 37, 70 and 150, noise-free and at 6 and 2 dB. The miss must come on the symbol k that
  the rule gives, with the cursor at D + 544 + 4(k + 1). The first, at exact timing, ends on
  symbol 95. With ``SEED=7`` its data arrives turned by 90 degrees, and a level taken with Q at
  its own instant let a candidate on symbol 87 pass the threshold (834 against 791), so the burst
  ended as ``hdr_fail`` on symbol 135 instead. The floating-point receiver's search keeps that
  candidate at 0.64 of its threshold.
* Three carriers sit 45 degrees off at 2 and 4 dB, so one rail is noise around zero for the whole
  search. They must run to the limit, as must the plain UW miss burst.
* Two bursts carry data from tracked symbol 80 to their UW (pattern 2). One is confirmed 8
  symbols into the sixth data block and the other on its last symbol. Both must be found on that
  symbol and decode.
* One burst has carrier blocks 0 and 1, data blocks 2 and 3 and three unbalanced blocks that
  are neither. Its search must end on symbol 111, the third of them, not on 95.
* One burst has data blocks 0 to 2 and a carrier after them, and the bench marks its record of
  symbol 49 with ``early_load``. The carrier blocks must not end its search, which holds past
  the limit and ends 112 symbols after the carrier, where a search that kept the data blocks
  would end on symbol 79.
* One noise-free burst has data blocks 2 to 6, a silent block 7 (M = 0) and data after it. The
  silent block neither counts nor ends the run, so its search must end on symbol 143, on the
  sixth data block, where a rule that took M = 0 as data would end it on symbol 127. The silence
  comes after symbol 96 because the level that scales the UW window is learnt on the first 96
  symbols.

That a UW miss burst has no UW to find comes from the floating-point receiver. ``gen.py`` runs the
receiver's UW search on the records that the bench will drive and redraws the data and noise of
any UW miss burst whose strongest candidate before the end of its search reaches 3/4 of the
receiver's threshold. Data whose rails change sign with probability 0.7 can correlate with a UW.
Over seeds 1 to 12 of both builds, 16 of the 360 UW miss bursts were redrawn, and on two of them
the receiver would have found a UW (1.09 and 1.02 times its threshold). The margin covers the
unit's quantizer, whose step moves by 4/3 or 3/2 while the level settles.

Three groups of bursts check the UW estimates directly.

* The timing sweep has 64 noise-free bursts with the UW end at every 1/64 symbol of one symbol,
  cycling through the four patterns and the four rotations. Both the reported TOA and the
  unrounded timing preset of the first header symbol must be within 1/64 symbol of the
  instant given by ``gen.py``.
* The residual-angle bursts are sent at 6 dB with the carrier 30, -30, 40 and -40 degrees off
  at the UW, four of each, and with a header that is really encoded. The carrier phase at the
  first header symbol must be within 10 degrees, and a soft-decision Viterbi decoder in the
  testbench must return the sent header from the unit's soft symbols. At 40 degrees the
  neighbouring rotation toward the residual is also accepted in the report.
* The drift bursts stand for late detections without the preamble estimate. The bench's
  demodulator runs 0.001 to 0.0023 cycle per symbol off until frame sync moves
  ``carrier.freq``, and the carrier meets the NCO at the middle of the UW. There are four
  noise-free bursts, eight at 10 dB and four at 6 dB. After the UW the phase must be within 12
  degrees and the frequency within 8e-4 cycle per symbol, the estimate's pattern bias, plus four
  standard deviations of its noise at 10 and 6 dB. The header must decode, and the reported
  frequency must meet the same limit, and their reported rotation, taken against the preamble
  reference, must be the one sent. The bench has no carrier loop, so only the header signs of
  these bursts are checked.

One noise-free burst checks the seeds of the preamble reference. Its preamble runs to tracked
symbol 399 as that of the hold burst does, but its carrier phase jumps by 0.3 cycle at symbol 337,
so without seeds P closes on the jump, is stale by the UW and the UW reads one rotation off.
``gen.py`` runs the floating-point receiver's follow blocks and reference on the records that the
bench will drive. It hands the bench the seeds of the clean blocks (symbols 321 to 401) and checks
that the receiver gives the sent rotation with them and another one without them. The unit must
report the sent rotation, and ``sw_fsync_chk`` asserts that every seeded symbol that goes on
searching writes back P at the seed less 45 degrees, open and at full weight, and that seeds come
only on search records. The bench has no carrier loop, so only the
header signs of this burst are checked.

Every burst but the drift bursts has ``carrier.loaded`` set, as from a demodulator that loaded the
preamble estimate, and no burst but the seeded one carries a seed.

The testbench also prints the carrier phase error at the first header symbol of every good
burst. The results below are from ``make unit-fsync SEED=11`` (errors in 1/64 symbol, limits in
parentheses).

.. list-table::
   :header-rows: 1

   * - Result
     - small
     - large
   * - TOA RMS at 10 dB, 64 bursts
     - 0.96 (1.43)
     - 0.95 (1.43)
   * - TOA RMS at 6 dB, 64 bursts
     - 1.57 (2.27)
     - 1.66 (2.27)
   * - Worst TOA error of the other noise-free bursts
     - 0.73
     - 0.91
   * - Timing sweep, worst reported TOA error
     - 1.00 (1.00)
     - 1.00 (1.00)
   * - Timing sweep, worst timing preset error
     - 0.63 (1.00)
     - 0.63 (1.00)
   * - Carrier phase RMS at 6 dB
     - 2.57 degrees
     - 2.32 degrees
   * - Carrier phase RMS and worst, 30 and 40 degrees at the UW
     - 2.83, 4.84 degrees (10)
     - 2.26, 4.95 degrees (10)
   * - Drift bursts, phase RMS and worst at the header
     - 4.46, 7.40 degrees
     - 4.39, 8.98 degrees
   * - Drift bursts, worst frequency error after the step, noise-free and noisy
     - 5.3e-4, 5.8e-4 cycle per symbol
     - 4.4e-4, 8.4e-4 cycle per symbol
   * - Worst deviation of the window level from the bench's average
     - 11.6 (16)
     - 10.1 (16)

Both columns were measured with the window level read on both rails at tau. Before that change
the small build gave 0.94 and 1.61 for the TOA RMS and 2.64 and 2.90 degrees for the phase RMS,
with every other figure the same. The noise-free drift bursts reach the header 0.3 to 7.2 degrees
off in the small build and 2.3 to 5.0 in the large, with at most 5.3e-4 cycle per symbol left,
within the pattern bias described under UW frequency estimate.

The sweep's true instants fall on the TOA grid, so its reported errors are whole steps and 1.00
means one step off. With the earlier 4-bit window and the parabola on M alone the same sweep
gave a worst reported error of 7.00 and a worst preset error of 6.94 on the small build. All
sixteen residual-angle bursts then kept their full angle at the header, and two of them decoded
a wrong header.

At the top level ``make top-toa_rms BUILD=small SEED=11`` gives a TOA RMS error of 0.99/64
symbol at 10 dB and 1.40/64 at 6 dB over 64 bursts each, against limits of 1.43 and 2.27, and
every burst of that test reports ``ok``. The unit has not yet been through static timing
analysis.
