Interface
=========

The block has one clock, ``clk_i`` at 575 MHz, and one synchronous active-low reset,
``rst_ni``. Samples of every channel enter on one AXI4-Stream, reports and payload bytes leave on
another, and firmware drives the block through a 32-bit AXI4-Lite slave. Two builds come from the
same RTL through the parameters of ``sw_bdm_top``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Small
     - Large
     - Meaning
   * - ``NumChannels``
     - 8
     - 32
     - Channels
   * - ``MaxDepth``
     - 4
     - 8
     - Largest interleave depth I

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - Sample valid
   * - ``s_axis_tready_o``
     - out
     - 1
     - Sample ready, low only in reset
   * - ``s_axis_tdata_i``
     - in
     - 32
     - I in bits 11:0, Q in bits 27:16, two's complement. Bits 15:12 and 31:28 are ignored
   * - ``s_axis_tuser_i``
     - in
     - 5
     - Channel number
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Output valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - Output ready, any pattern
   * - ``m_axis_tdata_o``
     - out
     - 64
     - Report or payload beat
   * - ``m_axis_tkeep_o``
     - out
     - 8
     - Valid bytes, all ones except on the last payload beat
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of a burst
   * - ``m_axis_tuser_o``
     - out
     - 1
     - High on report beats, low on payload beats
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data. ``awprot`` and ``arprot`` are ignored and
       ``wstrb`` must be all ones
   * - ``pps_i``
     - in
     - 1
     - Pulse per second, asynchronous, rising edge active
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, high while any enabled status bit is set

Samples whose ``tuser`` is not below ``NumChannels`` are accepted, discarded and counted in
``STRAY_COUNT``. The sample input takes one sample per cycle in any channel order. Sample *n* of a
channel is the *n*-th sample with that channel number accepted since reset, counting from 0.

Channel operation
-----------------

Each channel is in one of four modes, which firmware reads in ``CH_STATUS.MODE``.

.. list-table::
   :header-rows: 1

   * - Mode
     - Value
     - Activity
   * - Idle
     - 0
     - Samples are counted and discarded
   * - Search
     - 1
     - The energy detector looks for a preamble inside the open window
   * - Acquire
     - 2
     - 128 symbols of the preamble are collected and searched for the carrier frequency
   * - Track
     - 3
     - The burst is demodulated, its UW found and its header and payload decoded

Setting ``CH_CFG.ENABLE`` moves an idle channel to search. The channel processes its samples in
order from a read cursor, so everything a burst produces depends only on that channel's samples,
never on the load on other channels or on the output backpressure.

Detection
~~~~~~~~~

In search and acquire modes the samples at the cursor are taken in groups of four, starting at
the sample where search began. For each group the mean sample power
e = (sum of I\ :sup:`2` + Q\ :sup:`2`) / 4 updates a long average
E\ :sub:`L` += (e - E\ :sub:`L`) / 16. E\ :sub:`L` starts from zero when the channel enters search
from idle and after a normal end of burst. ``CH_THRESHOLD`` is compared with it in the same units
(LSB\ :sup:`2`). A ``CH_THRESHOLD`` of 0 or 1 acts as 2, and the register reads back the value
written.

A burst is detected after a group when E\ :sub:`L` >= ``CH_THRESHOLD`` and the detection point
D, the first sample after that group, lies in the open window. Acquisition then sums the samples
D + 32 to D + 543 four at a time and takes a 128-point FFT of the sums, so bins are 1/128 of the
symbol rate apart. The strongest bin within ``CH_CFG.ACQ_RANGE`` bins of zero, refined by a
parabola through it and its neighbours, gives the coarse frequency. The peak passes when 8 times
its power is at least the summed power of all 128 bins and that sum is not zero. Tracking then
starts at sample D + 544.

The energy detector keeps running on the samples of the FFT window. A failed peak test is counted
in ``CH_PEAK_FAIL`` and returns the channel to search at sample D + 544 with the detector as the
FFT window left it. A detection decided by the group that ended at D + 543 is then taken at
D + 544, so while E\ :sub:`L` stays above the threshold the detections repeat 544 samples
(136 symbols) apart. We call each of them a link of a chain.

After a normal end of burst the channel returns to search at the sample after the burst's last
sample, with E\ :sub:`L` at zero.

Detection after a failed burst
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A burst that ends in ``hdr_fail``, a UW miss or a truncation may still be on air. Where its length
is known, detection is held off to its last sample. Otherwise the channel goes on searching as
after a failed peak test, and the chain of links finds the next burst.

.. list-table::
   :header-rows: 1

   * - Failed burst
     - Search resumes
   * - Truncated after its header was checked, by carrier loss or dropped samples in the payload
       (the ``truncated`` report carries the header)
     - After the burst's last sample L, as after a normal end at L
   * - ``hdr_fail``, UW miss, truncated before its header was checked
     - At the cursor, with the detector as the burst's FFT window left it
   * - Samples dropped in search or acquire
     - At the next sample to arrive, with the detector as the last group before the drop left it

Known length
^^^^^^^^^^^^

L is the sample nearest the Q-rail instant of the last payload symbol, projected from the symbol at
which the burst was abandoned at exactly four samples per symbol. With tau the I-rail instant of
that symbol in samples (integer and fraction) and r the number of payload symbols from it to the
end, counting it, L = floor(tau + 4 (r - 1) + 2.5). For a burst that runs to its end this is the
last sample given under Tracking. The channel returns to search at its cursor, or after dropped
samples at the next sample to arrive, and steps its samples with detection held off. The step of
the first sample at or after L + 1 restarts the groups and E\ :sub:`L` from zero, exactly as a
normal end at L would, and detection follows the usual rule from that sample on. If the cursor is
already past L + 1, the restart comes with its first sample. Samples dropped during the hold-off
do not change L.

For example, a payload of 2,000 symbols that loses its carrier at payload symbol 1,200 is
truncated when the lock detector drops, some 20 symbols later at 10 dB, with r of about 780. The
channel then steps the remaining 3,100 or so samples without detecting and restarts at L + 1. A
burst that follows at the minimum guard of 8 symbols is detected as after a normal end.

Unknown length
^^^^^^^^^^^^^^

After ``hdr_fail``, a UW miss or a truncation before the header was checked, the channel returns
to search at its cursor (the sample at which its next symbol would have been fetched) with the detector state that the failed burst's own FFT window left:
E\ :sub:`L`, the position in the group of four and a pending detection from the group that ended
at D + 543. The pending detection is taken at the first sample searched, so while the failed burst
is still on air the next link follows at once, and the links then repeat 136 symbols apart. Each
link fails its peak test on the payload. After samples dropped in search or acquire the detector
keeps the state it had before the drop in the same way. No rule waits for the energy to fall, so
no threshold setting, power ratio between two bursts or payload pattern holds detection off
through the next preamble.

A link passes the peak test when its FFT window holds enough of the next preamble. How many
symbols x it needs depends on what fills the rest of the window, because the payload of the
failed burst spreads its power over all bins while the preamble puts nearly all of its own into
one. We count x from the I-rail instant of the first preamble symbol to the end of the FFT window.
The table gives the largest x at which a window still failed and the smallest at which one
passed, with a random payload of the failed burst ending at the minimum guard of 8 symbols before
the preamble. Each figure is the extreme over 500 draws of both bursts' carrier offsets (up to
0.125 of the symbol rate), phases and timing, taken at every window end from 16 symbols before the
preamble to 136 symbols into it with the peak test above. In the 10 dB columns the next burst has
an Es/N0 of 10 dB and the failed burst shares its noise. The script is ``dv/model/chain_sweep.py``
(``--trials 500 --seed 11``).

.. list-table::
   :header-rows: 1

   * - Before the preamble
     - Largest failing x, noise-free
     - Largest failing x, 10 dB
     - Smallest passing x, noise-free
     - Smallest passing x, 10 dB
   * - Silence
     - 16.0
     - 27.7
     - 15.7
     - 9.3
   * - Failed burst 10 dB weaker
     - 24.3
     - 32.0
     - 6.0
     - -5.4
   * - Failed burst of equal power
     - 50.1
     - 53.0
     - 8.1
     - 11.4
   * - Failed burst 20 dB stronger
     - 116.8
     - 117.9
     - -8.1
     - 88.7

A link that holds fewer than the largest failing x can fail, and the next link comes 136 symbols
after it, so the chain detects the next burst at most that many symbols into its preamble. This
stays inside the 119 symbols for which a late detection decodes (Tracking) up to a failed burst
20 dB stronger than the next one, with about one symbol to spare at 10 dB. A link that passes
tracks from before the UW, and the UW then ends 455 - x symbols after D.

A link's coarse frequency can be further off than the 0.3 of a bin that a window full of preamble
leaves, because a short stretch of preamble gives a wide peak and the failed payload beside it moves
the parabola. In the draws of the table, up to 1.4 % of the window positions that passed with x of
7.5 or more were more than a bin off. The worst was 3.7 bins off at equal power and 7.6 bins behind
a failed burst 20 dB stronger (6 of about 50,000 passing window positions were more than 4 bins
off). Such a link tracks the whole preamble estimate on the preamble, and the estimate takes out
these errors (Tracking), so the burst decodes as it would with the FFT's residual of 0.3 bin. The script
prints these coarse errors in its last three columns. The UW search limit of 448 symbols therefore
covers every link that passes with x of 7.5 or more. A pass with x below 7.5 is rare (3 of the
4,000 draws) and comes from the failed burst's own payload adding to the peak bin. Such a link ends
in a UW miss, search resumes behind the UW, and the next burst is lost.

A link can also pass on a stretch of a failed payload that is itself a carrier. Bytes 0x00 and 0xFF
code to constant symbols and the format has no scrambler, so a run of such bytes passes the peak
test like a preamble, and so does a payload that is a carrier to its end. Such a link tracks and
searches for a UW, and its search ends in one of three ways (Tracking). Coded data after the run
gives data blocks, and six of them end the search. Two to five data blocks followed by the next
preamble end it on the guard and the first preamble blocks, which are not data (Tracking), and the
next link then lands early enough in the preamble to decode it. A carrier that runs on into the next
preamble, as a payload that is a carrier to its end does, keeps the search holding past its last
candidate, so the search meets the next burst's UW itself. For example, a failed burst at rate 1/2
with RS(255,239), I = 1 and k' = 114 whose data bytes 90 to 113 are 0x00 gives a run of 187 constant
symbols and then 134 coded symbols. A window that opens on the run tracks the coded symbols as data
blocks, with a few that are neither, and the sixth data block ends the search before the next
preamble begins.

While a search holds past its last candidate, the carrier loop follows the carrier it holds on.
From tracked symbol 305 it sums the derotated symbols in halves of 8, two halves to a block of 16.
A half is clean when the magnitude of its sum reaches 5/8 of the sum of its symbols' magnitude
estimates max(\|I\|, \|Q\|) + min(\|I\|, \|Q\|)/2 and 1/16 of the nominal level of 8
preamble symbols at the burst's amplitude, and a block is clean when both halves are and the
smaller half level reaches 5/8 of the larger. When a block and the one before it are both clean
and all four half levels reach 5/8 of the largest, the loop moves its frequency by half the
residual that the phase step between the blocks shows, without turning its phase. The step is
unwrapped around twice the turn between the block's own halves. A burst behind a payload that is a carrier to its end is
therefore found also on another carrier a few FFT bins from the payload's, and neither a guard
with the next burst's own phase nor the UW of a next burst stronger than the payload moves the
frequency. A search that did not load the preamble estimate and has seen a data block (a window
that opened on a run, for example, which then tracks the payload's data and the next preamble)
starts following earlier, at the first of tracked symbols 113, 129, 145 and so on at which the
count of data blocks seen (Tracking) is not zero, and from there follows exactly as from 305.

Every step also restarts the burst's levels from the carrier that the loop follows. The
amplitude, against which the soft decisions are scaled and the lock detector later judges the
payload, becomes sqrt(2)/32 of the sum of the four half levels of the step, which is the
amplitude that a preamble of that level gives. Frame sync's UW window level takes the same value
from the next symbol on, so the UW threshold is half the peak of the carrier that the last step
saw. A clean block without a step restarts nothing. A next burst weaker than the carrier payload
or run in front of it is therefore found and decoded like one of equal power. The low floor lets
the first blocks of a next burst up to 18 dB below the carrier before it (the whole amplitude
range) pass as clean. Noise alone can pass the floor too, but a restart needs two clean blocks in
a row with even levels, which noise seldom gives.

The UW rotation r of a burst whose UW is found past the last candidate is taken against the
preamble in front of that UW, not against the carrier that the link tracked before. Every clean
follow block sets the reference of r to its own phase on the symbol after it, so r is measured
against the last such block before the UW and the preamble symbols after it. The floating-point
receiver reported the rotation sent for every one of the 478 good bursts that a held link found
behind a carrier payload (Verification, Payload runs in the floating-point receiver).

The chain can still lose a burst in three cases. A link that passes with x below 7.5, or one
whose coarse frequency is far enough off that the burst misses its UW, is described above. The
third is a next burst on another carrier behind a payload that is a carrier to its end, or behind
a run that fewer than two data blocks follow, when the follow does not bring the loop onto its
carrier, which happens more than about 4 bins from the payload's carrier and at low Es/N0. The
next preamble, seen near the payload's frequency, then either keeps the hold going while its UW
is missed or lets the hold lapse too late for the next link to decode it. In the floating-point
receiver (``dv/model/payload_runs.py``, 200 draws each, noise-free, 10 dB and 4 dB) 0, 0 and 7
good bursts were lost behind a carrier payload, 0, 1 and 4 behind a run that a link of the chain
reached, and 0, 0 and 1 behind a run that a window opened on. At 4 dB some of these are lost on
their own, as 2 of the same 200 are with a random payload.

Each link is a detection and follows the window rule (Windows), with one exception. A link taken
at the first sample searched after a failed link, whether that failed on its peak test or as a
burst of unknown length, belongs to the window of the failed link and is taken even if that
window has closed in between. A slot window that opens over the tail of a failed burst therefore
still catches its own burst. ``CANCEL`` ends this, and the next detection after it needs an open
window.

Tracking
~~~~~~~~

Tracked symbols are numbered from 0 at the start of tracking. Until the UW is found the timing
steps exactly four samples per symbol, so symbol k is fetched from sample D + 544 + 4k and has its
I-rail instant at D + 546 + 4k. The carrier loop runs from the start of tracking and stops
updating at sample D + 928, so the UW search cannot pull it towards a false phase. One symbol later
the frequency and phase are replaced by an estimate from the preamble, summed in eight 4-symbol
blocks (tracked symbols 1 to 32) and then in four 16-symbol blocks (symbols 33 to 96), the last of
which ends at D + 928. The short blocks give an early frequency, at which the long blocks are
summed, so the estimate takes out a coarse frequency error of up to 16 bins less a margin for
noise, whatever the loop did. It is loaded only when the last block reads at least 3/4 of a clean
preamble block (detection up to 24 symbols into the preamble) and the UW has not been found yet.
When the early frequency is 2 bins or more from the coarse frequency and the first 16-symbol block
passes the same test, the loop frequency is set to the early frequency on tracked symbol 49, with
the phase left as the loop had it. A carrier that far off turns the point faster than the loop
follows, and six search blocks of such a point would read as data and end the search with the
early UW miss described below.

A burst can be detected anywhere in its preamble, for example when a scheduled window opens in
the middle of it, and it decodes for any D from the preamble start up to 119 symbols into the
preamble. Later than that the UW begins before the second tracked symbol and is not found. When D
is late the loop reaches the UW before D + 928. From tracked symbol 16 on, a symbol whose
decisions leave the preamble point does not update the loop, and once the UW has been seen the
loop holds for the rest of the UW at the frequency it had found on the preamble. With D from 105
to 119 symbols into the preamble the first UW chips fall in tracked symbols 1 to 15, which still
update the loop on the preamble symbols and can turn the phase by up to about 48 degrees before
the hold. The UW correlation is then taken at that fixed frequency, and its residual
angle is applied to the carrier at the start of the header as for any burst.

A burst detected more than 24 symbols into its preamble reaches the UW without the preamble
estimate. Its FFT window held preamble alone, which leaves a frequency error of up to 0.3 of a
bin, and it can carry that error through the UW, where the phase then walks across it. For such
a burst the frequency error is also measured from the UW, as the phase difference
between its first half and the whole UW, and both the carrier frequency and the phase at the
first header symbol are corrected by it. The header then starts with the error of that estimate
only, about 7.6 degrees RMS from noise at 4 dB and 0.125 of the symbol rate and up to about 8
degrees from the UW pattern itself. With D from 105 to 119 symbols the phase turned on the first
UW chips also enters the estimate, and the frequency can then be up to about 0.002 cycle per
symbol off after it. The reported ``dfreq`` includes the correction. The loop then follows the
first 192 symbols after the UW with a wider frequency gain. A burst with the preamble estimate
gets the residual angle alone.

The UW must end within 448 symbols of D. The last candidate is taken at tracked symbol 311, and a
search that has confirmed none by symbol 312 ends there unless it holds. A search holds while a
carrier block (below) ended within the last 112 tracked symbols, because a preamble that continues
the carrier being tracked may still be followed by its UW. A search that holds takes a candidate
at every symbol and ends on the first symbol k from 312 on at which it no longer holds, or at
tracked symbol 32,767 at the latest. A UW confirmed past symbol 312 belongs to a preamble that
began after tracking did, so the preamble estimate, if it was loaded, came from another carrier.
Such a burst is treated as one detected more than 24 symbols into its preamble (below): its
frequency is measured from the UW, and the loop follows the first symbols after the UW with the
wider frequency gain. A search that ends
without a UW is a UW miss. The burst is
counted in ``CH_UW_MISS``, gives no report, and the channel goes on searching (Detection after a
failed burst) from sample D + 544 + 4 (k + 1), where symbol k + 1 would have been fetched, which is
D + 1796 for a miss at symbol 312.

A search also ends when the symbols it tracks look like modulated data rather than a preamble.
Each tracked symbol k has two soft decisions s\ :sub:`I` and s\ :sub:`Q`, 4-bit values from -7
to 7, the same as the Viterbi decoder gets for the symbols after the UW. The search symbols are
taken in blocks of 16, so block b holds symbols 16b to 16b + 15. Over a block S\ :sub:`I` is the
sum of s\ :sub:`I`, S\ :sub:`Q` the sum of s\ :sub:`Q` and M the sum of
\|s\ :sub:`I`\| + \|s\ :sub:`Q`\|. With A = \|S\ :sub:`I`\| + \|S\ :sub:`Q`\|, the block is a data
block when 2 A < M and a carrier block when 4 A >= 3 M and M > 0. Other blocks are neither. A
carrier gives nearly the same decisions on every symbol, so A comes close to M at any carrier
phase, while random data and the UW keep A well below M/2. A carrier whose phase turns across the
block, or coded data that happens to be unbalanced, can fall in between.

The search ends early on the last symbol of a block in two cases, unless that symbol confirms a
UW candidate, which is then found as usual:

* the block is the sixth data block since the start of the search or since the last carrier
  block, whichever is later;
* at least two data blocks have been seen, and the block is the third block in a row that is not
  a data block, or the second when one of those two is a carrier block.

The data blocks seen are counted from the start of the search, with one exception. When the
carrier loop takes the early frequency on tracked symbol 49 and no carrier block has ended since
the last data block, the count goes back to zero on that symbol. A coarse frequency 5 bins or
more off turns the preamble fast enough that its blocks read as data until the loop takes the
early frequency, and the blocks after that read as carrier blocks. For example, a link that
passes with a coarse frequency 6 bins off reads blocks 0 to 2 as data and blocks 3 and 4 as
carrier blocks, and without the restart it would end its search on symbol 79.

An early UW miss is handled exactly like any other UW miss. For example, a search that tracks
blocks 0 and 1 as data and blocks 2 and 3 as a carrier ends on symbol 63, the earliest early miss.
A UW and the symbol that confirms it span at most five blocks, and the blocks after a UW are data.
No block that lies inside a UW reads as a carrier block, and three blocks that are not data
cannot follow two data blocks that hold UW chips before the UW is confirmed. Either case can
therefore end the search of a real burst only if a block of its preamble reads as data and still
counts. In the floating-point receiver neither ended the search of a real burst at 2 dB
(Verification, Early UW miss on real bursts).

The UW is found at any of the four carrier phase rotations. The header follows it. A header with a
CRC error or an invalid field gives a ``hdr_fail`` report without bytes. Otherwise the payload is
demodulated and decoded, and the report carries its bytes. A burst ends on its last payload
symbol. Its last sample is the sample nearest the Q-rail instant of that symbol.

Lock is judged only while the payload is modulated, so a long run of 0x00 or 0xFF bytes, which
codes to a constant carrier, does not truncate a burst, and neither does a payload that is a
carrier to its end. A few symbols into such a stretch the carrier loop changes to a detector that
works on a constant carrier. A stretch that starts with the phase already far off can still slip
a quadrant, and the burst then ends ``rs_fail``. In the floating-point receiver, with the carrier
ahead of the matched filter up to 0.25 of the symbol rate, that happened to 6 of 500 payloads of
0x00 bytes and 22 of 500 of 0xFF bytes at 4 dB and to 0 and 1 of 500 at 6 dB
(``dv/model/constant_slip.py``, seed 11, on b6c7509).

Windows
~~~~~~~

Each channel has an active window and a next window. Firmware writes ``CH_WIN_OPEN_LO``,
``CH_WIN_OPEN_HI`` and ``CH_WIN_LEN`` and then writes ``ARM`` to ``CH_WIN_CMD``. The window goes
into the active set if that is empty, otherwise into the next set. A scheduled window is open for
the samples *n* with ``open_at`` <= *n* < ``open_at`` + 4 ``len_sym``. A free-running window is open
for every sample from the moment it becomes active until it is cancelled.

Windows gate detection only. A burst whose detection point lies in the window runs to its end
even if the window closes meanwhile. A link taken at once after a failed link belongs to the window of
that link (Detection after a failed burst). When the cursor in search mode reaches the close of the
active window, the next window becomes active. A window whose close is already at or behind the
cursor when it becomes active is discarded, counted in ``CH_WIN_DISCARD`` and flagged in
``IRQ_STATUS.WINDOW``. A channel tracking a burst handles its windows when it returns to search,
so a window queued while a burst runs past the current window's close opens correctly.

Writing ``CANCEL`` empties both sets. Cancelled windows are neither counted nor flagged, and a
burst already detected in one of them runs to its end. Writing ``ARM`` and ``CANCEL`` together
cancels the active and the next window and then makes the staged window the active one, with the
next set empty. The new window starts with its own state, as if it had been armed into empty sets,
whether or not the cancelled window had been open. If its close is already at or behind the
cursor, it is discarded, counted in ``CH_WIN_DISCARD`` and flagged in ``IRQ_STATUS.WINDOW`` at the
channel's next step in search. For example, with the cursor at sample 10,000 inside an open
free-running window, ``ARM`` with ``CANCEL`` of a window for samples 5,000 to 8,999 leaves both sets
empty after that step, with ``CH_WIN_DISCARD`` one higher and ``IRQ_STATUS.WINDOW`` set.

Dropped samples
~~~~~~~~~~~~~~~

Each channel's ring holds 256 samples. A sample that arrives while its channel's ring is full is
dropped and counted in ``CH_DROPPED``. From the first drop on, every further sample of the channel
is dropped too, until the burst in progress has been abandoned. A burst past its UW ends as
``truncated``. An earlier one ends without a report and is counted in ``CH_DETECT`` only. The ring
is then emptied, the cursor restarts at the next sample to arrive, and the channel searches.
Detection is held off to the burst's last sample if its header had been checked. Otherwise the
detector goes on with the state it had before the drop (Detection after a failed burst). Sample numbering is never disturbed, so later TOAs and windows stay exact.

Disabling a channel
~~~~~~~~~~~~~~~~~~~

Clearing ``CH_CFG.ENABLE`` raises a disable request, shown in ``CH_STATUS.DISABLE_PENDING``. It is
applied at the channel's next processing step even if no sample arrives. A burst past its UW ends
with a ``truncated`` report. An earlier one ends without a report and is counted in ``CH_DETECT``
only. The channel then becomes idle. A disable leaves the window sets, the configuration and the
counters as they are.
Reports of the channel's earlier bursts still queued in the decoders are delivered normally.
Writing ``ENABLE`` as 1 has an effect only while the channel reads idle.

A burst that waits for its header decoding when a disable or a drop ends it is reported at once,
but the channel stays in track until that decoding has come back, because the decoder keeps only
one header job per channel. Only then is the ring emptied or the channel made idle.

Decoding
~~~~~~~~

Every burst whose UW is found yields exactly one report. A channel's reports leave in the order of
its bursts, reports of different channels in the order their decoding completes. A codeword is
reported as corrected only if its error locator has degree at most *t* and exactly that many
distinct roots at positions inside the shortened codeword. Otherwise its bytes are delivered as
received, its entry in the report is 0xFF and the burst's status is ``rs_fail``.

Reports
-------

A report is four beats with ``tuser`` high, followed by the payload beats. Bursts that end in
``hdr_fail`` or ``truncated`` have no payload beats, and ``tlast`` is set on the fourth beat.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 4:0
     - Channel
   * - 0
     - 9:8
     - Status: 0 ``ok``, 1 ``rs_fail``, 2 ``hdr_fail``, 3 ``truncated``
   * - 0
     - 11:10
     - UW rotation *r*: the UW and everything after it arrive multiplied by j\ :sup:`r` against
       the preamble's carrier
   * - 0
     - 14:12
     - Inner rate code
   * - 0
     - 15
     - RS code
   * - 0
     - 19:16
     - Interleave depth I
   * - 0
     - 27:20
     - k'
   * - 0
     - 44:28
     - Header spare bits
   * - 0
     - 63:48
     - Payload byte count, I k' for a burst with bytes, else 0
   * - 1
     - 51:0
     - TOA, sample count times 16 plus the 1/64-symbol fraction
   * - 2
     - 31:0
     - Frequency offset in Hz, two's complement
   * - 2
     - 47:32
     - Es/N0 in 0.25 dB steps, two's complement
   * - 3
     - 8c+7:8c
     - Corrected byte count of codeword *c*, or 0xFF if it failed, 0 for *c* >= I and for reports
       without payload
   * - payload
     - 
     - Data bytes of codeword 0, then codeword 1 and so on, byte 0 in bits 7:0

Unlisted bits are 0. The header fields are those decoded, also for ``hdr_fail``. A burst truncated
before its header was checked reports them as 0. The frequency offset is the coarse FFT estimate
plus the carrier loop's frequency at the end of the header, scaled by ``CH_SYM_RATE`` as set at
detection. Above 4 dB Es/N0 a report's fields stay within these limits.

.. list-table::
   :header-rows: 1

   * - Field
     - Limit
   * - TOA
     - within 1/4 symbol of the true instant, with an RMS error at most 1.5 times the modified
       Cramer-Rao bound at 6 and 10 dB Es/N0
   * - Frequency offset
     - within 0.5 % of the symbol rate
   * - Es/N0
     - within 1.5 dB between 4 and 20 dB, and at least 18 dB above 20 dB

For a ``truncated`` report the limits hold for the TOA, and for the frequency offset only if the
header was checked. Its Es/N0 is free.

With ``m_axis_tready_i`` held high, a burst's first report beat is valid within 23,000 cycles of
the cycle its last sample was accepted. For a ``hdr_fail`` report, and for a ``truncated`` report
that ended on lost lock, the bound counts from the cycle in which the last sample that the burst
used was accepted. The latency of a report truncated by a disable or by dropped samples is free.

Registers
---------

Addresses are byte addresses. Global registers sit at 0x0000. Channel *c* has a block at
0x1000 + 0x80 *c* for *c* below ``NumChannels``. Every other address, and every address that is not
a multiple of 4, is unmapped and answers SLVERR, and a write to it has no effect. A write to a read-only register is ignored and answered
OKAY. Reads of ``CH_WIN_CMD`` return 0.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x53574244
     - Block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - 
     - Bits 7:0 ``NumChannels``, bits 11:8 ``MaxDepth``, bits 31:16 version 1
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit 0 ``REPORT``: a report's last beat left. Bit 1 ``WINDOW``: a window was discarded.
       Bit 2 ``DROP``: a sample was dropped. Bit 3 ``PPS``: a PPS edge was latched
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x014
     - ``PPS_COUNT``
     - RO
     - 0
     - PPS edges since reset
   * - 0x018
     - ``STRAY_COUNT``
     - RO
     - 0
     - Samples discarded for an out-of-range channel number

.. list-table:: Channel registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - ``CH_CFG``
     - RW
     - 0
     - Bit 0 ``ENABLE``, bits 5:4 ``UW_SELECT``, bits 13:8 ``ACQ_RANGE`` in FFT bins,
       which must be 1 to 32 while ``ENABLE`` is set
   * - 0x04
     - ``CH_SYM_RATE``
     - RW
     - 0
     - Symbol rate in symbols per second
   * - 0x08
     - ``CH_THRESHOLD``
     - RW
     - 0
     - Bits 23:0, detection threshold in LSB\ :sup:`2`, 0 and 1 acting as 2
   * - 0x0C
     - ``CH_STATUS``
     - RO
     - 0
     - Bits 1:0 ``MODE``, bit 2 ``DISABLE_PENDING``, bit 3 active window set, bit 4 next window set
   * - 0x10
     - ``CH_WIN_OPEN_LO``
     - RW
     - 0
     - ``open_at`` bits 31:0
   * - 0x14
     - ``CH_WIN_OPEN_HI``
     - RW
     - 0
     - Bits 15:0 ``open_at`` bits 47:32, bit 31 ``FREE_RUN``
   * - 0x18
     - ``CH_WIN_LEN``
     - RW
     - 0
     - ``len_sym``, window length in symbols
   * - 0x1C
     - ``CH_WIN_CMD``
     - WO
     - 
     - Bit 0 ``ARM`` queues the staged window, bit 1 ``CANCEL`` empties both sets
   * - 0x20
     - ``CH_SAMPLE_COUNT_LO``
     - RO
     - 0
     - Samples accepted, bits 31:0
   * - 0x24
     - ``CH_SAMPLE_COUNT_HI``
     - RO
     - 0
     - Bits 47:32 of the value read through the last ``_LO`` read
   * - 0x28
     - ``CH_PPS_LATCH_LO``
     - RO
     - 0
     - Sample count at the last PPS edge, bits 31:0
   * - 0x2C
     - ``CH_PPS_LATCH_HI``
     - RO
     - 0
     - Bits 47:32 of the value read through the last ``_LO`` read
   * - 0x30
     - ``CH_OK``
     - RO
     - 0
     - Reports with status ``ok``
   * - 0x34
     - ``CH_RS_FAIL``
     - RO
     - 0
     - Reports with status ``rs_fail``
   * - 0x38
     - ``CH_HDR_FAIL``
     - RO
     - 0
     - Reports with status ``hdr_fail``
   * - 0x3C
     - ``CH_TRUNCATED``
     - RO
     - 0
     - Reports with status ``truncated``
   * - 0x40
     - ``CH_UW_MISS``
     - RO
     - 0
     - UW searches that ended without a UW, at the limit or early
   * - 0x44
     - ``CH_PEAK_FAIL``
     - RO
     - 0
     - Detections that failed the peak test
   * - 0x48
     - ``CH_DROPPED``
     - RO
     - 0
     - Dropped samples
   * - 0x4C
     - ``CH_WIN_DISCARD``
     - RO
     - 0
     - Discarded windows
   * - 0x50
     - ``CH_DETECT``
     - RO
     - 0
     - Detections

Counters are 32 bits and wrap. The 48-bit values are read low word first: a read of any ``_LO``
register stores bits 47:32 of the same value in one shadow register, which every ``_HI`` register
returns.

``CH_SYM_RATE``, ``UW_SELECT``, ``ACQ_RANGE`` and ``CH_THRESHOLD`` are sampled at each detection,
so a change while a burst runs applies from the next detection. The window registers act at once.

PPS latch
~~~~~~~~~

``pps_i`` passes a two-stage synchronizer. Let E be the first clock edge at which ``pps_i`` is
sampled high after being sampled low. Every channel's ``CH_PPS_LATCH`` then holds the number of
samples of that channel accepted at clock edges up to and including E + 1, ``PPS_COUNT``
increments, and ``IRQ_STATUS.PPS`` is set. The synchronizer leaves reset low, so ``pps_i`` held high
through the end of reset counts as an edge.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - AXI4-Lite read and write on the same address
     - The read returns the value before the write if its address is accepted no later than the
       later of the write's AW and W, and the value after the write once the write's BVALID has
       risen. In between it can return either
   * - Counter read in the cycle it increments
     - The read returns the value before the increment
   * - ``ARM`` with both window sets full
     - SLVERR, the sets are unchanged
   * - ``ARM`` and ``CANCEL`` in one write
     - Both sets are emptied, then the staged window becomes the active one
   * - ``ARM`` or ``CANCEL`` while the channel tracks a burst
     - Acts at once on the window sets, the burst continues
   * - ``CANCEL`` within a few cycles of the sample at which the active window closes
     - Both sets are empty afterwards, whichever cycle the command lands on
   * - ``ARM`` with ``CANCEL`` within a few cycles of the sample at which the active window closes
     - The staged window becomes the active one and stays until its own close, whichever cycle the
       command lands on. A burst detected at a sample that was processed before the command took
       effect can still count as inside the cancelled window
   * - ``ENABLE`` cleared while a symbol of the channel is in flight
     - The disable is applied when that symbol retires
   * - ``ENABLE`` written as 1 in the cycle the channel becomes idle
     - Ignored, the channel must read idle before the write
   * - Configuration written while a burst runs
     - Applies from the next detection
   * - PPS edge in the cycle a sample arrives
     - As defined for the PPS latch above
   * - ``IRQ_STATUS`` bit cleared in the cycle its event recurs
     - The bit stays set
   * - Output backpressure of any length
     - Reports wait, then decoding stalls, then tracked channels stop. Samples are dropped only
       once a channel's ring is full

Reset
-----

One cycle of ``rst_ni`` low resets the block. While ``rst_ni`` is low, ``s_axis_tready_o``,
``m_axis_tvalid_o``, ``irq_o`` and every AXI4-Lite ready and valid output are low, so no port
accepts a transfer. Reset clears every register to its reset value, every channel to idle with both
window sets empty, every sample count, counter and queue. Reports not yet sent are lost. The first
cycle after ``rst_ni`` rises can carry a sample, a register access or a PPS edge. Disabling a
channel is not a reset of it and ends only its burst (Disabling a channel).
