Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given only the
requirements and the plan. They worked concrete cases through it and reported faults they could
show. A second reading later added the cases from 10 on, and a review of the changes to the carrier
recovery, frame sync and memories added those from 16 on. A review of the hold-off rule, the window
hand-over and the late-detection hold added those from 21 on, and a review of the hold-off to a
known last sample, of a rule that follows failed bursts and of the UW frequency estimate added those
from 29 on. A review of the detection rule after a failed burst, the chain of peak tests, added
those from 34 on, and the work on that rule added 39 and 40. A review of the early UW miss and of
the lock detector's gate for carrier payloads added those from 41 on. The work on the preamble
estimate for links left more than a bin off added 47, the work on the reported UW rotation of late
detections 48, the work on the Es/N0 estimate at wide offsets 49, the trace of a payload of 0xFF
bytes lost in the large build 50, and a review of the rotation reference and the equalized Es/N0
moments added those from 51 to 54. The work on the preamble estimate for detections left more than
2.5 bins off added 55, the work on bursts behind a payload that is a carrier to its end added 57, a
review of the carrier follow added 58 to 62, the work on windows that open on a run inside a failed
payload added 63, and the work on early UW misses of real bursts added 64, the work on weaker bursts
behind a held search 65, the work on the UW rotation of noisy late bursts and of links tracked from
early in the preamble 66, the work on the Es/N0 of short reports at offsets 67, the work on constant
payloads that slip a quadrant 68, the trace of the remaining rotation misses 69, and the work on the
Es/N0 of ``hdr_fail`` reports 70. Each row gives the failing case, its severity, the fix that the
specification and RTL now carry, and the test or run that covers it. Where that test is not yet in
the suite, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A UW rotated by 90 or 270 degrees sums to zero in a plain correlation at the half-symbol
       alignment (peak 36 instead of 128 noise-free), so about half the bursts are lost.
     - High
     - Separate I-rail and Q-rail partial sums, C_I + C_Q at the symbol alignment and C_Q - C_I at
       the half-symbol alignment. The rotation turns the carrier NCO and, for 90 and 270 degrees,
       moves the timing by half a symbol.
     - ``rotation``: bursts turned by 0 to 3 quarter turns after the preamble, each rotation
       reported, exact payload, TOA within 1/4 symbol. Passes in both builds.
   * - 2
     - A channel's next Viterbi job overwrites survivors its own traceback still reads, when its
       jobs run back to back after backpressure is released. A header job could overwrite them too.
     - High
     - A channel is not eligible for its next job until its traceback has finished. Header jobs use
       a survivor buffer of their own. ACS writes and traceback reads never meet on one macro.
     - Viterbi unit test with channels posting back to back and long output holds, and
       ``backpressure`` at the top level. Both pass. The proof ``vit_scheduler`` shows no payload
       job while the channel's previous job or traceback is open. ``held_burst`` holds the output
       for a whole rate 7/8 burst and releases it as every other channel completes a header, and
       passes in both builds.
   * - 3
     - The timing loop cannot lock on the constant preamble, so a stamp read at the UW end is taken
       mid pull-in, and a start near half a symbol slips by one symbol.
     - High
     - The timing NCO runs at nominal rate until the UW is found. The UW is correlated at four phases
       T/4 apart, the TOA comes from a parabola over phase with a bias table, and the NCO is preset
       from it.
     - ``toa_rms``, 64 bursts at each of 6 and 10 dB with timing offsets over a whole symbol,
       against 1.5 times the MCRB, passes (``make top-toa_rms BUILD=small SEED=11``). The frame
       sync unit test sweeps the UW end over every 1/64 of a symbol without noise.
   * - 4
     - Where search resumes after ``hdr_fail`` depends on other channels' load, because the header
       result returns whenever the Viterbi backlog allows.
     - High
     - A channel issues no payload symbol until its header result is back.
     - ``hdr_fail`` runs each failing header followed at minimum guard by a good burst, and
       passes. ``hdr_fail_load`` runs such a pair alone and with every other channel loaded and
       finds both reports equal in every field. Passes in both builds.
   * - 5
     - After a failure in mid-burst the channel detects inside the failed burst and loses the
       next burst's preamble.
     - Medium
     - A burst truncated in its payload is held off to its projected last sample. After
       ``hdr_fail``, a UW miss or a truncation before the header the chain of failed peak tests
       finds the next burst (rows 34 to 40). The energy hold-off of the first fix was withdrawn.
     - ``hdr_fail`` and ``truncated`` (carrier dropped in the payload), each followed at minimum
       guard by a good burst. Both pass. ``recover_alone`` also holds each good burst's report to
       its report after silence. It fails as a listed known issue: the decoded fields agree, but
       the burst after ``hdr_fail`` is detected by a link of the chain, so its frequency moves by
       10 Hz at seed 11.
   * - 6
     - Disabling a channel races with its in-flight write-back, which stores track mode again.
     - Medium-high
     - A disable is a request that the writer of the current mode applies, posting ``truncated``
       for a burst past its UW. Enable is accepted only while idle. Queued work drains.
     - ``disable`` clears enable past the header and re-enables for a good burst, and passes.
       ``disable_points`` disables at seven points of a burst, the FFT wait included, and
       passes in both builds.
       ``disable_regs`` disables in search, in acquire, after the acquisition samples (the FFT
       wait), before the UW, past the header and with the report still in the decoders, with an
       enable written while the disable is pending.
   * - 7
     - A window written while the channel is busy, or with ``open_at`` already passed, never opens.
     - Medium
     - Window registers act at once with an active and a next set. A window is open over
       [open_at, close). A window whose close has passed is discarded and counted.
     - ``windows`` (a burst before any window, one in a scheduled window, one in the queued next
       window) passes. The acquisition unit test covers a window already closed when it becomes
       active. ``window_cases`` arms a window after its ``open_at``, queues next windows while
       bursts run past the active close and arms a window after its close, and passes in both
       builds.
   * - 8
     - The latency budget undercounted the end of the burst, and two-stage GF multiplies doubled
       Berlekamp-Massey, together exceeding 23,000 cycles.
     - Medium
     - The final symbol issues once its decision samples are in. Berlekamp-Massey alternates
       between two codewords.
     - Report latency is checked on every burst by the scoreboard (worst 1,003 cycles in
       ``full_load``). ``latency_worst`` ends a longest burst on every channel together at
       64 ksym/s with I = ``MaxDepth``. Its worst report latency is 7,801 cycles with
       ``make top-latency_worst BUILD=large SEED=11`` and 5,214 cycles with ``BUILD=small``.
   * - 9
     - A five-cycle demodulator issue cannot be met through one sample-ring port.
     - Medium
     - The budget is 9 cycles per issue, 64 Msym/s against 16.4 Msym/s needed.
     - ``full_load``, every channel at 512 ksym/s in real time at minimum guard, no sample
       dropped. Passes in the small build. In the large build (``make top-full_load BUILD=large
       SEED=11``) no sample is dropped, but the run fails on one Es/N0 estimate.
   * - 10
     - After samples are dropped, the ring's contents skip the gap, so the cursor's count falls
       behind the sample count and every later TOA and window of the channel is off.
     - High
     - From the first drop every sample of the channel is dropped until the burst is abandoned.
       The ring is then emptied and the cursor restarts at the next sample's own number.
     - The ``ingest`` proof shows the ring fill equals sample count minus cursor (bounded, 28
       cycles). ``drop_toa`` holds the output until a channel drops inside a burst, and the next
       burst's TOA equals its TOA after silence. Passes in both builds. ``counters`` overflows a
       ring at one sample per cycle past the header, which gives one ``truncated`` report, and
       then decodes a good burst with its TOA in bounds. ``drop_holdoff`` requires that nothing is
       detected in the rest of a burst that overflows in its payload, which is held off to its
       known last sample, and passes.
   * - 11
     - A false detection just before a good preamble fails the peak test, and the hold-off rule
       then waits for the energy to fall, which the good burst prevents, so it is lost.
     - Medium
     - A failed peak test keeps the energy averages and re-detects at once. Only a truncation in
       the payload, whose length is known, holds detection off.
     - The acquisition unit test repeats detections on a noise burst that fails the peak test.
       ``false_detect`` sends noise that fails the peak test 8 symbols before a good preamble, and
       the burst decodes as it does after silence. Passes in both builds.
   * - 12
     - The decision-directed carrier loop keeps running through the UW at unknown timing. At
       half a symbol off its stable points move by 90 degrees, so the phase turns within the UW
       and the correlation splits between alignments.
     - High
     - The carrier loop holds its frequency and stops updating at a fixed sample offset after the
       detection point (D + 928) until the UW is found.
     - ``rotation``, ``toa_rms`` and ``sweep`` draw timing offsets over a whole symbol. The
       frequency left at the hold used to turn the phase by 30 to 60 degrees before the UW. The
       preamble frequency estimate loaded at the hold (row 16) and the residual angle taken from
       the UW correlation now remove it, and ``sweep`` decodes every clean and 10 dB burst over
       the whole acquisition range.
   * - 13
     - A channel whose samples stop can never be disabled, because the disable waits for a
       write-back that needs a new sample.
     - Medium
     - A pending disable with nothing in flight issues a visit that needs neither samples nor
       soft-ring room. Its write-back applies the disable.
     - ``disable_points`` stops the samples before the UW and in the payload, then disables,
       and the channel reaches idle with one ``truncated`` report or none. Passes in both
       builds. ``disable_regs`` stops the samples past the header, then disables, and the channel
       reaches idle with one ``truncated`` report.
   * - 14
     - A later burst's header overwrites the only header register while an earlier burst still
       waits for its payload decoding, which then runs with the wrong code.
     - High
     - Each burst's fields travel in a descriptor, two per channel. Decoding parameters travel with
       the Viterbi post and the decoded bytes. A channel without a free descriptor stalls before
       its UW.
     - The ``descriptor_store`` proof shows a slot never has two owners. ``three_queued`` holds
       the second of three bursts' reports while the third header is decoded, and all three are
       exact. Passes in both builds. With the first report held instead, the third burst
       stalls before its UW and is lost to a ring overflow, as the specification allows.
   * - 15
     - A burst flushed while its header job is still queued leaves that job behind. Frame sync
       dropped the channel's next header result, but the Viterbi merges the next burst's header
       post into the queued job, so the dropped result was the next burst's own header and that
       burst waited until it was truncated.
     - High
     - A channel flushed while it waits for its header result is reported at once but stays in
       track, with its cursor held, until the result is back and taken. Only then does the flush
       apply. A channel never posts a header while its previous header job is out.
     - Frame sync unit test, a flush in the header wait whose result is held past the next
       burst's header post, then a good burst on the same channel. Checker assertions on header
       posts and on bursts left with a header job out.
   * - 16
     - A detection late in the preamble puts the second block of the preamble frequency estimate on
       UW symbols. With a window opening 60 symbols into the preamble, block B covers UW symbols 5
       to 36, and the load sets the frequency up to one FFT bin off, so the UW can be missed or
       the reported frequency leaves its tolerance. A load after the UW was found would also
       overwrite the rotation and residual angle.
     - Medium
     - The estimate is loaded only when the magnitude of its last block is at least 3/4 of a
       clean block (row 47), and never after the UW was found. A channel whose decisions stop
       matching the preamble switches its loop to decisions.
     - The demodulator unit test's late-detection run (detection 0, 30, 60 and 100 symbols into the
       preamble, 6 dB, offsets up to 0.125 of the symbol rate) reaches the UW on every channel
       with the frequency and phase in tolerance. After the UW two channels at +0.125 lost lock
       while the loop kept running into the UW. With the hold from the first UW chip and the
       wider gears after the UW for a burst without the load, the run passes in both builds, and
       ``late_window`` decodes clean and 10 dB bursts whose window opens up to 119 symbols into
       the preamble.
   * - 17
     - The preamble phase budget added correlated errors as independent and used 6 dB instead of
       the 4 dB minimum.
     - Low
     - Restated at 4 dB with the correlation. At the end of the UW the error is 14.6 degrees (one
       standard deviation) and exceeds 45 degrees in 2e-3 of bursts, at the UW centre 7e-5.
     - Design figures only. ``sweep`` and ``toa_rms`` run at 6 dB and above.
   * - 18
     - Subtracting the mean power of the cross-rail ISI that a carrier offset causes leaves the
       Es/N0 estimate spread by several dB at the edge of the acquisition range above 12 dB.
     - Medium
     - The predicted ISI term is gone. The ISI is measured and taken off by the equalizer of row
       48.
     - See row 49.
   * - 19
     - A window command with ``CANCEL`` and ``ARM`` that meets the step which retires the active
       window lets the step's pop retire the newly armed window, so its burst gets no report.
     - Medium
     - Each channel's window carries a tag that every command writing the active word advances.
       The view and the pop carry the tag, and a stale pop is dropped. A read of the word being
       written takes the new value.
     - ``window_race`` sweeps ``ARM`` with ``CANCEL``, and ``CANCEL`` alone, over 31 cycle offsets
       around such a step. It failed at 8 offsets before the fix and passes.
   * - 20
     - The synthesis figures predate the 6-bit UW window, the wider context and the memory changes.
     - Low
     - Synthesis rerun.
     - ``make synth BUILD=large``, figures in the synthesis notes and the README.
   * - 21
     - At 0.125 of the symbol rate a payload stretch in which both rails alternate is a tone at
       0.625 of the symbol rate, of which the matched filter passes about a tenth, so S falls to
       about P/20 + N and the hold-off after ``hdr_fail`` ends inside the payload. The channel
       then fails peak tests inside the burst, and a burst at minimum guard can be lost as a UW
       miss (14 of 120 at 10 dB in the review's model). At 4 dB noise dips do the same.
     - High
     - A burst truncated in its payload, by carrier loss or dropped samples, is held off to its
       projected last sample. After ``hdr_fail`` and a UW miss the energy hold-off is gone and the
       chain of peak tests finds the next burst (rows 34 to 40).
     - ``holdoff_payload`` passes with the hold-off to the known last sample, and
       ``holdoff_truncated`` puts a good burst at minimum guard behind carrier drops at both edges
       of the range and passes. ``holdoff_edge`` checks the chain through 16 ``hdr_fail`` bursts
       at the edge and passes, as does ``holdoff_uw_miss``. ``holdoff_hdr_fail`` and
       ``holdoff_6db`` decode every good burst and stay listed known issues on the Es/N0 of one
       ``hdr_fail`` report each.
   * - 22
     - After a burst much stronger than the next one, its tail keeps S above half the threshold
       for about 6.5 symbols, so with the threshold near 2N the hold-off can outlast the minimum
       guard and the next burst is lost.
     - Medium
     - The energy hold-off is withdrawn, so no threshold setting holds detection off.
     - ``holdoff_hdr_fail``, ``holdoff_uw_miss`` and ``holdoff_spacing`` put thresholds at 2N + 1
       and 3N, and ``chain_sweep`` failed bursts 20 dB stronger. Every good burst decodes.
   * - 23
     - With ``CH_THRESHOLD`` of 0 or 1, half of it is 0 and the hold-off never ends.
     - Low
     - The register block gives the datapath a threshold of at least 2. A written 0 or 1 acts as 2
       and reads back as written. With the hold-off gone this keeps a noise-free channel from
       detecting on exact silence.
     - ``holdoff_spacing`` runs noise-free channels at thresholds 0 and 1 and passes.
   * - 24
     - The acquisition page cleared the seen flag only when the active set empties or a command
       puts a window in, so a next window promoted by a pop seemed to inherit the flag.
     - Low
     - Every pop clears the flag in the RTL, which the acquisition page now states.
     - The acquisition unit test and ``window_cases`` pop windows into the next one. A promoted
       window that is already closed after a seen one has no test of its own.
   * - 25
     - A burst detected late enough to miss the preamble estimate starts its header with the walk
       of the held frequency error, 25 to 31 degrees in the demodulator's late-detection run. At
       4 dB that loses 11.5 to 12.2 % of the headers in the review's model, against 0.3 to 0.4 %
       without a phase error.
     - High
     - Frame sync estimates the frequency from the first half and the whole of the UW and applies
       it with the residual angle (Frame sync, UW frequency estimate). The entry gear lost its
       integrator for such bursts, which only added noise once the estimate was in.
     - ``late_4db`` compares late and on-time headers at 4 dB, the drift bursts of
       ``unit-fsync`` check the estimate, and ``make late-sweep`` and ``+late_detection`` run the
       loop after it.
   * - 26
     - The Es/N0 moments start at the UW, inside the loop's transient after a late detection, so a
       short late burst reads low (6.0 dB for 10 dB in the review's model).
     - Medium
     - A burst without the preamble estimate restarts its moments 48 symbols after the UW, past
       the entry gear and the start of the recover gear's integrator.
     - ``late_esn0``. Its 48 shortest bursts with the window 100 symbols into the preamble read
       9.77, 14.06 and 19.34 dB on average at 10, 14 and 20 dB, and the lowest at 20 dB reads
       18.5 dB, exactly the tolerance (17.75 dB before the restart). The review model's deeper
       readings were not seen.
   * - 27
     - With detection 105 to 119 symbols into the preamble the first UW chips fall in the phase
       gear, which still updates on the preamble symbols and turns the phase by up to 48 degrees.
     - Low
     - The Tracking section states it. Holding on decisions away from the preamble point from
       symbol 1 was tried and slowed the phase gear, so a burst at 6 dB took a false
       ``data_seen`` on the preamble, and it was not kept.
     - ``make late-sweep``, both builds (detection up to 119 symbols). The large build's sweep
       failed on one burst at 119 symbols until the UW frequency estimate went in.
   * - 28
     - The demodulator page could be read as adding the loop frequency to C only on symbols that
       update the loop, which would bias the preamble estimate now that symbols are skipped.
     - Low
     - The RTL adds it on every symbol, which the page now states.
     - The demodulator unit test's frequency check at the hold.
   * - 29
     - Following an ``hdr_fail`` or UW-miss burst in track mode, with its symbols discarded, until a
       four-symbol average of its decision-rail level falls below half its amplitude. At 6 dB and
       below the noise alone holds that level up through an 8-symbol guard, and the next
       preamble then keeps it up, so the next burst is followed as part of the failed one and
       lost (17 % at 6 dB and 50 % at 4 dB in the review's model, where the energy rule lost
       none).
     - High
     - Not built. The chain of peak tests replaces both that rule and the energy hold-off
       (rows 34 to 40).
     - The review's model only.
   * - 30
     - At 0.125 of the symbol rate the decision-rail level of that rule depends on the data. Both
       rails alternating with equal bits leave 0.31 of the amplitude noise-free, and random data
       at 10 dB ended the rule inside 17 to 23 of 300 payloads in the review's model.
     - High
     - Not built, as row 29.
     - The review's model only.
   * - 31
     - A hold-off that ends inside an abandoned payload starts a chain of failed peak tests 136
       symbols apart. A link 81 to 92 symbols before the next preamble passes the peak test on
       the second part of its FFT window, and the next burst's UW then ends 401 to 412 symbols
       after the detection, beyond the limit of 400, so the good burst is a UW miss.
     - Medium
     - The UW limit became 432 symbols of the detection point, and 448 since (row 34).
     - ``chain_sweep`` steps the links across the next preamble and passes. ``make unit-fsync``
       checks the miss at the limit.
   * - 32
     - With detection 105 to 119 symbols into the preamble the phase turned on the first UW chips
       enters the UW frequency estimate, by 1e-3 to 2e-3 cycle per symbol for a 48 degree turn,
       as large as the FFT residual the estimate removes.
     - Low
     - Kept. The estimate still takes out most of the phase ramp, the large build's late sweep
       now passes where it failed, and its worst burst leaves the preset 9.2 degrees and 1.75e-3
       cycle per symbol off and makes 9 decision errors against a limit of 16.
     - ``make late-sweep``. No run at 4 dB checks the frequency after the step at these points.
   * - 33
     - The candidate can be up to an eighth of a symbol off the true timing, where the UW
       pattern's cross-rail terms bias the estimate by up to 8.5e-4 cycle per symbol and the
       header phase by up to 14 degrees, about 3 degrees at the exact timing.
     - Low to medium
     - Stated in Frame sync (UW frequency estimate) and budgeted in the bench. The floating-point
       receiver forms both sums at the candidate's sample phase, so it has the same bias.
       Interpolating the estimate to the parabola's fine offset would remove it and is not done.
     - The drift bursts of ``unit-fsync`` (limits 12 degrees and 8e-4 cycle per symbol plus four
       standard deviations) and ``late_4db``.
   * - 34
     - A ``hdr_fail`` burst at 14 dB followed at minimum guard by a 24 dB burst, threshold 3N. A link
       114 to 122 symbols before the preamble holds 14 to 22 preamble symbols and passes, and the
       UW then ends up to 442 symbols after detection, past the limit of 432. 3.5 % of good
       bursts lost at the centre, 5.1 % noise-free, every one behind a slot window opening 117
       symbols before the preamble.
     - High
     - UW search limit 448 symbols after detection (visit 312).
     - ``chain_sweep`` (failed burst 10 dB weaker, 18 pairs in ``make test``, 756 in full) and
       ``chain_windows`` (window opening 117 symbols before the preamble). The short sweep
       passes. The full sweep decodes all 756 good bursts since row 47 and fails only on Es/N0
       readings (README, Known issues). ``chain_windows`` decodes every good burst and is a listed known issue on one ``hdr_fail``
       report's Es/N0.
   * - 35
     - A run of 0x00 or 0xFF bytes inside a failed payload codes to a constant carrier and passes
       the peak test. Rate 1/2, RS(255,239), I = 1, k' = 40 with the last 8 data bytes 0x00:
       links 200 to 286 symbols before the next preamble pass and search for a UW past the next
       preamble, about 64 % of good bursts lost.
     - High
     - Partly fixed. The early UW miss ends a search after six blocks of 16 symbols in a row whose
       soft-decision sums read as data (rows 39 and 41), so a link that passed on a run gives way
       once enough data follows the run. Behind the case above too little data follows, and the
       Interface page states that as a residual limit of the rule (row 42).
     - ``chain_runs`` and ``chain_runs_end`` (runs of 8 and 16 bytes at the start, middle and end
       of the payload) and ``chain_carrier``. The model side is in Verification (Chain tests).
   * - 36
     - A slot window from p - 64 to p + 64 around a preamble at p, the previous slot's burst 20 dB
       stronger, failed and on air until p - 8. The link at p - 64 fails, and the next link at
       p + 72 is after the close.
     - Medium
     - A link taken at the first sample searched after a failed link belongs to that link's window,
       even if the window has closed. ``CANCEL`` ends this.
     - ``chain_windows`` (windows opening 64 and 117 symbols before the preamble over a failed
       burst 10 and 20 dB stronger) decodes every good burst; a listed known issue on one
       ``hdr_fail`` report's Es/N0. The acquisition unit test checks the exception and ``CANCEL``.
   * - 37
     - An FFT frame with no power passes the peak test (8 x 0 >= 0). Noise-free, threshold 0 or 1,
       a good burst 272 to 313 symbols after a failed one: a link in the silence passes, tracks
       to the UW limit and the good burst is lost.
     - Medium
     - A frame whose summed power is zero fails the peak test.
     - ``holdoff_spacing`` (noise-free, thresholds 0 and 1, gaps of 272 to 313 symbols) passes, and
       the acquisition unit test has a zero frame.
   * - 38
     - With the failed burst 20 dB stronger, 49 to 57 % of good bursts are detected 25 to 102
       symbols into the preamble, without the preamble frequency estimate.
     - Low
     - None to the rule. The late path decodes them, and the Es/N0 of a burst without the preamble
       estimate now restarts its moments 48 symbols after the UW.
     - ``chain_sweep`` checks the good bursts' Es/N0 and passes. ``late_esn0`` passes at seed 11
       with no margin.
   * - 39
     - An early end of the UW search once the carrier loop's data score has stayed at 8 or more
       for 96 symbols. At 2 dB the quadrant gear often locks a preamble a quadrant off, the data
       score then reads the preamble as data, and the search ends before the UW: 285 of 2,000
       real bursts at 2 dB and 21 of 1,000 at 4 dB in the floating-point receiver.
     - High
     - The data score was dropped as the early end's test (rows 35 and 41).
     - ``dv/model/early_end.py`` (Verification, Early UW miss on real bursts).
   * - 40
     - A link whose FFT window ends fewer than 7.5 symbols into the next preamble can still pass on
       the failed burst's own payload adding to the peak bin (3 of 4,000 draws). Its UW then ends
       past D + 448, and the next burst is lost.
     - Low
     - None. The Interface page states it as a residual limit with the chain's peak-test table.
     - ``dv/model/chain_sweep.py``. No top-level test lands a link there.
   * - 41
     - An early UW miss on counts of hard-decision changes (12 or more in a block of 16 symbols,
       six blocks in a row). A carrier that the loop holds about 45 degrees off the preamble point
       makes one rail change on every second symbol, so about 6 % of preamble blocks at 2 dB read
       as data. Two such blocks ahead of the UW complete the run, and 5 of 3,000 real bursts at
       2 dB at the edge of the range lost their search (11 of 2,000 in ``early_end.py``).
     - High
     - The blocks are judged on soft-decision sums, 2 (\|S\ :sub:`I`\| + \|S\ :sub:`Q`\|) < M,
       which read a carrier alike at every phase. No real search ended early in 9,500 searches
       at 2 and 3 dB, from search, from slot windows opening 30 to 88 symbols into the preamble
       and from early links.
     - ``dv/model/early_end.py`` (Verification, Early UW miss on real bursts) and the frame sync
       unit test (carriers held 45 degrees off at 2 and 4 dB run to the limit).
   * - 42
     - A link that passes on a run of 0x00 bytes less than about 96 symbols of data before the
       next preamble cannot complete six data blocks, and a block of random data reads as a
       carrier about 3 times in 100, which restarts the run. In the case of row 35 at 10 dB, 33
       and 38 of 90 link positions still lose the good burst for two of six seeds, none for the
       other four (54 to 71 without the early miss).
     - Medium
     - Fixed later by the search rules of row 56: a carrier block alone restarts the run, two data
       blocks and then two that are not end the search, and a carrier holds it past the last
       candidate.
     - ``chain_runs_end`` decodes all its good bursts in ``make test``, and 32 of 32 in its full
       run on the first form of those rules.
   * - 43
     - A valid burst whose data bytes are all 0x00 codes to a carrier from the header on. The lock
       surplus gets nothing from a stretch without transitions, decays to zero and turns negative
       on noise, so every such burst with a full-length payload ends ``truncated`` (60 of 60 at
       10 dB in ``constant_payload``), and so do long runs of 0x00 or 0xFF inside a payload.
     - High
     - The surplus moves only while a decision activity over the earlier symbols stands at its
       gate (row 44).
     - ``constant_payload`` (every byte 0x00 or 0xFF, runs of 64 and 200 bytes), ``chain_carrier``
       and the demodulator unit test's carrier payloads.
   * - 44
     - A gate that moves the surplus only on symbols whose own Q decision changed selects symbols
       whose surplus terms it is correlated with. A carrier parked 90 degrees off then reads as
       locked at 4 dB (0 of 8 carrier steps truncated, 8 of 8 without the gate), and the burst
       runs on to ``rs_fail``.
     - High
     - The gate reads a 5-bit activity of the earlier symbols' decision changes (gain 2 per
       changed rail, loss 1 per symbol, gate at 16). A 90-degree step in data truncates 43 to 113
       symbols after the step at 4 dB, as without a gate.
     - The demodulator unit test (carrier drop, wrong rails and carrier payloads) and
       ``truncated``, ``holdoff_truncated``.
   * - 45
     - Payloads of 0x00 bytes at 4 dB fail in 11 to 15 % of bursts in the floating-point receiver,
       and about 1 % at 6 dB. The carrier loop's transition detector gets no error from a constant
       carrier, so the phase walks on the residual frequency and slips a quadrant.
     - Medium
     - None. The Interface page states it under Tracking.
     - The floating-point receiver. ``constant_payload`` at 6 dB passes at seed 11.
   * - 46
     - A payload of 0xFF bytes is not a carrier to its end, because the RS parity of 0xFF bytes is
       not constant.
     - Low
     - Wording. Only 0x00 bytes give a carrier payload to its end.
     - ``chain_carrier`` uses 0x00 bytes.
   * - 47
     - A chain link whose FFT window holds only part of the next preamble can leave its coarse
       frequency more than a bin off (1.31 bins with 38 preamble symbols in the window, noise-free).
       The two-block preamble estimate wrapped its 64-symbol lag at one cycle, so it could only
       express one bin either way. The loop cannot follow more than about 1.4 bins before its data
       score stops it, so the load put the frequency 1/64 cycle per symbol off, and the good burst
       behind a failed one missed its UW, noise-free and at 10 dB in both builds.
     - High
     - Six 16-symbol blocks whose phase steps are unwrapped one block at a time and summed with the
       weights 1, 2, 2, 2, 1, which gives the two-block estimate over a range of 4 bins. The clean
       test reads the last block at 3/4 of a clean one, because at 0.48 a late burst of
       ``late_esn0_short`` loaded and failed its header.
     - The demodulator unit test's set with the coarse frequency 1.3 and 2 bins off (noise-free to
       4 dB, tracking from 20 to 50 symbols into the preamble) failed on every channel before and
       passes. The top-level test ``chain_coarse`` (hdr_fail and good burst pairs whose link holds
       20 to 50 preamble symbols, noise-free and at 10 dB) lost 9 of 16 good bursts before in both
       builds and passes in the small build on the final RTL. The full ``chain_sweep``, on the
       revision with the clean test at 0.48, decoded all 756 good bursts, including the three it
       lost before.
   * - 48
     - A burst detected 105 to 119 symbols into its preamble reports a neighbouring UW rotation,
       with every payload, TOA and frequency right (``late_rotation``, 6 of 48 noise-free bursts at
       seed 11). The phase gear takes the first UW chips for preamble symbols and turns the NCO by
       up to about 48 degrees, and frame sync took the rotation of the peak against that NCO.
     - Medium
     - For a burst without the preamble estimate frame sync keeps the preamble's phase against the
       NCO beside the loop, taking off every loop step, and reports the rotation of the UW against
       it, walked back to the UW's start with the UW frequency estimate (Frame sync, Reported
       rotation).
     - ``late_rotation``. The floating-point receiver in ``dv/model/late_rotation.py`` (Verification,
       UW rotation of late detections), which gives the residual misses at 4 and 6 dB.
   * - 49
     - With the carrier offset ahead of the matched filter, the Es/N0 estimate took the ISI power
       predicted from the frequency, 7.2 f\ :sup:`2` (a1/2)\ :sup:`2`, off the second moment. At
       20 dB above about 0.1 of the symbol rate the corrected noise moment was a small difference
       of two large numbers, and readings ran from 13 to 50 dB (28 of 96 bursts of the full
       ``esn0_offset`` outside the limit, 26 of 128 in the unit test's Es/N0 sweep at 0.125).
     - Medium
     - A second set of moments on samples four symbols old, after a twelve-tap LMS equalizer has
       taken the other rail's chips and the own rail's neighbours off them. The ISI taken off
       counts as signal, the equalizer acts only while the lock detector's activity stands at its
       gate, and the reading is the larger of the plain and the equalized set. Offsets of 0.2 of
       the symbol rate and more still miss (README, Known issues).
     - The full ``esn0_offset`` reads 14 of 96 outside, all at 0.20 to 0.24 of the symbol rate, and
       stays a known issue. The unit test's Es/N0 sweep passes at 12 to 24 dB. ``constant_payload``
       and the unit test's carrier payloads check the activity gate.
   * - 50
     - The timing loop filter truncated its two right shifts, which loses about half an LSB every
       symbol. On a constant carrier the detector reads only noise and nothing pulls tau back, so
       a payload of 0xFF bytes at rate 1/2, I = 8 and k' = 223 (14,272 constant symbols before the
       parity) ended with tau about three samples off and every codeword failed, at 6 dB in the
       large build, where the floating-point receiver decoded it.
     - High
     - Both shifts round to nearest, the integral one with ties away from zero. The loop also
       holds, integrator and proportional step, on the symbols whose decision activity is below
       the lock surplus gate, so tau moves at the held integrator on a constant run, in the block
       and in the floating-point receiver alike.
     - ``constant_payload`` in the large build, and the demodulator unit test, which prints the
       timing error at the end of every constant run (within 0.29 sample in the large build).
       The bound checker asserts the held integrator, and the model comparisons check the
       receiver's hold.
   * - 51
     - A window 118 or 119 symbols into the preamble leaves only symbol 0 on the preamble. UW
       chips on the next symbols lie within 45 degrees of it and pull the preamble reference, and
       the UW angle averages chips seen through the NCO that the phase gear turns, so the reported
       rotation is off by one (8 of 600 noise-free bursts in the floating-point receiver).
     - Medium
     - None in this release. Taking the loop's own steps under the UW chips off the UW angle would
       remove most of it (README, Known issues).
     - ``dv/model/late_rotation.py`` with windows 118 and 119. ``late_rotation`` draws windows from
       105 to 119 symbols and passes at seed 11. ``late_rotation_noise`` (4.5 to 7 dB) reads
       another rotation on 6 of 192 bursts by name, all with windows 113 to 119 symbols in, and
       fails in ``make test`` (seed 11).
   * - 52
     - A noisy symbol 0 sets the preamble reference more than 45 degrees off, and when no later
       preamble symbol falls within 45 degrees of it the reference is never corrected (6 of 1,000
       bursts at 6 dB with windows 25 to 104 symbols in, in the floating-point receiver).
     - Medium
     - None in this release. Two rules that set the reference again were tried in the receiver and
       each made another case worse.
     - ``dv/model/late_rotation.py`` at 6 dB, windows 25 to 104. ``late_rotation_noise`` draws the
       case, and none of its 96 bursts with windows 25 to 104 symbols in missed (seed 11).
   * - 53
     - With the carrier ahead of the matched filter at 0.125 to 0.18 of the symbol rate, a
       ``hdr_fail`` report's equalized moments have had about 42 updates from zero taps and read
       low (60 of 60 outside the limit at 20 dB, 35 of 100 at 10 dB, in the floating-point
       receiver).
     - Medium
     - The taps are seeded at the UW from the loop frequency and the amplitude (row 66).
     - ``esn0_hdr_offset`` at 14 to 20 dB (row 66).
   * - 54
     - A payload of 0xFF bytes at 20 dB and 0.125 to 0.18 of the symbol rate closes the activity
       gate after the header, the taps freeze with about 58 updates, and the reading is low (19 of
       30 outside the limit at 0.15 in the floating-point receiver).
     - Medium
     - The taps start from their seed (row 66) instead of zero. The frozen taps were not measured
       again.
     - Floating-point receiver runs only. No test of the suite draws the case.
   * - 55
     - A detection whose FFT window holds 7.5 or more symbols of a preamble beside another burst's
       payload (a chain link, or the first detection of a window that opens over a burst's tail)
       can leave the coarse frequency 2.5 to 7.6 bins off. The six-block estimate of row 47
       unwrapped 4 bins and summed its blocks at the loop's frequency, which a stopped loop leaves
       that far off, so the last block read below 3/4 of a clean one (from about 2.5 bins with
       noise and 3.8 bins noise-free). The load was skipped and the burst missed its UW or reported
       a wrong rotation. In the floating-point receiver, on draws picked by the acquisition's own
       arithmetic with windows ending 8 to 40 symbols into the preamble, 3 of 16 such bursts were
       lost noise-free and 4 of 5 at 4 dB.
     - High
     - The estimate sums the point at tau turned by a phase of its own, which the CORDIC applies
       in a seventh slot, so the loop's steps leave the sums. Eight 4-symbol blocks unwrap up to 16
       bins and give an early frequency on symbol 33, and four 16-symbol blocks are summed at that
       frequency, so the clean test reads them near 1 at any coarse error. The loop takes the early
       frequency on symbol 49 when it is 2 bins or more off and the first long block passes the
       clean test, because six search blocks of a point that keeps turning read as data. A test on
       the short blocks alone was tried in the receiver first and loaded UW chips for windows 88 to
       119 symbols into the preamble (25 to 38 % of those bursts lost at 4 dB and noise-free), so
       the loop load waits for a long block at the early frequency. The context keeps the same
       width (estimate phase and early frequency in place of the correction and its sum).
     - The demodulator unit test's coarse set, now with coarse errors of 2.5 to 7.6 bins, and
       floating-point receiver runs (single bursts up to 9.5 bins off decode as often as bursts
       with none from 4 dB to noise-free, the failed-burst placements above, and ``dv/model/late_rotation.py`` at windows 0 to 119, which
       give the same results as before). ``chain_coarse`` draws coarse errors above 1.1 bins only
       and does not yet reach this range.
   * - 56
     - A window opens on a run of 0x00 bytes near the end of a failed rate 1/2 payload, and a
       burst follows on the same carrier at the minimum guard. The coded data after the run reads
       as data blocks with one unbalanced block among them, which restarts the run of six, so the
       search runs through the next preamble to tracked symbol 312, the next link starts after the
       UW and the burst is lost. Fewer than six blocks of parity after the run, and a payload that
       is a carrier to its end, lose the next burst the same way.
     - High
     - Blocks are classed as data, carrier or neither, and only a carrier block restarts the run.
       A search that has seen two data blocks ends on the second non-data block in a row, and a
       search past its last candidate holds while a carrier block ended within 112 symbols, with a
       UW found there taking the UW frequency path (Interface, Tracking).
     - ``chain_runs_end``, ``chain_run_window``, ``chain_carrier`` with every good burst required,
       and ``dv/model/payload_runs.py``. A next burst on another carrier behind a payload that is
       a carrier to its end is row 57.
   * - 57
     - A link passes on a ``hdr_fail`` payload that is a carrier to its end, and the next burst
       follows at the minimum guard on another carrier 1 to 4 bins away. Its preamble still reads
       as carrier blocks at the frequency the loop was loaded with, so the search holds, but the
       UW correlation at that frequency error fails and the burst is lost (45 of 200 in the
       floating-point receiver noise-free, nearly all 1 to 4 bins off).
     - High
     - From tracked symbol 305, while no UW is found, the loop sums the point at tau in 16-symbol
       blocks, and two clean blocks in a row turn the frequency by half the residual they show
       (Interface, Detection after a failed burst). Rows 58 to 61 give the tests that make a block
       clean and allow a step. The reach is about 4 bins, and everything before symbol 305 is
       unchanged.
     - ``carrier_handover`` (16 pairs 1 to 4 bins apart, 11 lost before the change, none after),
       the full ``chain_carrier`` (6 of 32 lost before, none after), the follow sets of the
       demodulator unit test, and ``dv/model/payload_runs.py --case carrier`` (45, 46 and 43 of
       200 lost noise-free, at 10 dB and at 4 dB before, 0, 0 and 7 after).
   * - 58
     - A failed rate 1/2 burst whose payload of 0x00 bytes is a carrier to its end is followed at
       the minimum guard by a good burst 2.5 bins lower, noise-free. The follow block that holds 5
       guard symbols and 11 symbols of the new preamble reads 0.65 of a clean block and passes,
       and the new burst's own phase, 0.55 cycle from the payload's, is taken as a frequency step.
       The loop moves 1.8 bins the wrong way, no later block is clean, and the hold lapses 122
       symbols into the preamble, too late for the next link (4 of 60 lost at -3 and -2.5 bins).
     - High
     - Each block is summed as two halves of 8 symbols, and a step is taken only when the four
       halves of the block and of the one before it all reach 5/8 of the largest. A guard of 8
       symbols leaves at least one weak half, so the phase of a new burst never enters a step.
     - The demodulator unit test's second follow set (a guard across a half, +-2.5 bins
       noise-free, -3 and +1.5 bins at 10 dB), and floating-point receiver runs of the chain from
       the failed burst's own detection, 40 draws per step from -4 to +4 bins: none lost
       noise-free, 1 of 360 at 10 dB.
   * - 59
     - The pair of row 58 4 bins apart. A block turns by half a cycle, the wrapped step reads the
       wrong way, the loop moves 2 bins off, and the good burst is lost as in row 58 (27 of 60 at
       -4 bins, as without the follow). At 4 dB noise wraps steps from 3.5 bins on.
     - Medium
     - The step is unwrapped around twice the turn between the block's own halves, which are 8
       symbols apart and unambiguous to 8 bins. The reach then ends where the half tests fail, a
       little above 4 bins.
     - The runs of row 58 at +-4 bins: none lost noise-free, 1 of 80 at 10 dB.
   * - 60
     - The pair of row 58 with the good burst 10 dB stronger than the payload, on the payload's
       own carrier. A block was judged clean against the amplitude measured on the payload, so the
       blocks that hold the stronger burst's UW chips passed, their random angles stepped the
       frequency inside the UW, and the header failed (39 of 40 lost at 0 to 2 bins, where before
       the follow 0 were lost on the payload's own carrier).
     - High
     - A half is clean when its sum reaches 5/8 of the sum of its points' magnitude estimates
       (the larger rail plus half the smaller) and a floor of the nominal level (row 64). A
       16-symbol span of any UW pattern sums to at most 0.44 of its magnitudes, so UW chips fail
       at any level.
     - The demodulator unit test's second follow set (next bursts 10 and 16 dB stronger running
       into their UW), and the runs of row 58 with the good burst 10 dB stronger (none of 360 lost
       noise-free or at 10 dB) and 16 dB stronger (none of 60).
   * - 61
     - The pair of row 58 with the good burst 3 dB weaker than the payload, 3 bins off. Its blocks
       never reached the clean level set by the payload, the loop took no step, and 40 of 40 were
       lost. A good burst 6 dB weaker is lost at any offset, with or without the follow.
     - High
     - The half test of row 60 no longer depends on the payload's level, so a burst 3 dB weaker is
       followed (0 to 3 of 40 lost per step from -4 to +4 bins, noise-free and at 10 dB). A burst
       6 dB weaker has no fix: the UW threshold, the lock level and the soft-decision scale come
       from the level of the first tracked symbols, which the payload set. It is listed in the
       README's known issues.
     - The runs of row 58 with the good burst 3 and 6 dB weaker (6 dB: 60 of 60 lost at 0 and
       +-2 bins, 58 of 60 without the follow).
   * - 62
     - A good burst found by the held search behind a carrier payload reports its UW rotation
       against a reference that the payload set and that has aged out, and against an NCO phase
       that the payload set, so the rotation is right about one time in four (12 of 16 wrong in
       ``carrier_handover``). Header and payload are right.
     - Medium
     - A clean follow block opens the preamble reference again at its own angle less 1/8 cycle,
       with full weight, score 0 and age 0. The demodulator hands the angle to frame sync with
       the symbol record.
     - ``carrier_handover`` (rotation checked on all 16 good bursts), the frame sync unit test's
       seeded burst behind a carrier phase jump, the demodulator unit test's seeds against the
       receiver's block angles, and ``dv/model/payload_runs.py --case carrier`` (0 of 176, 175
       and 163 bursts found by a held link with another rotation, noise-free, 10 dB and 4 dB).
   * - 63
     - A window opens on a run of 0x00 bytes inside a failed payload that a single data block
       follows, and the next burst is on another carrier. The preamble estimate is spoiled by the
       data block, the loop stays at the run's frequency, the next preamble reads as carrier
       blocks so the search does not end early, and the UW comes before symbol 305, where the
       follow started. 7 of 200 good bursts were lost noise-free in the floating-point receiver.
     - Medium
     - A search that has seen a data block and did not load the preamble estimate starts the
       follow at the first block from symbol 113. A normal burst without the estimate was
       detected late, and its blocks from there hold UW chips and header symbols, which are not
       clean, so its reports do not change.
     - ``chain_run_window`` in full, ``dv/model/payload_runs.py --case window`` (7, 2 and 3 of 200
       lost before, 0, 0 and 1 after) and 3,906 normal bursts through the receiver with and
       without the early start (early-miss draws at 2 to 10 dB, late windows 0 to 119 symbols
       from noise-free to 2 dB, and the bursts dumped by the tests), whose reports are identical.
   * - 64
     - The early UW miss on two non-data blocks after two data blocks ends real searches. A burst
       detected 87 symbols into its preamble at 10 dB reads UW blocks 2 and 3 as data and UW
       blocks 4 and 5, turned by the residual frequency, as neither (A of 54 and 66 against M of
       108 and 116), and ends on symbol 95, two symbols before its confirmation, without a report.
       A link with a coarse frequency 5.3 to 7.9 bins off reads its first preamble blocks as data
       and the blocks after the early load as carrier blocks, and ends on symbol 79 (20 of 24
       such placements in the floating-point receiver, noise-free). That burst is then found only
       by the next link, late in its preamble.
     - High
     - The second case ends on the third non-data block in a row, or on the second when one of
       the two is a carrier block. No block inside a UW reads as a carrier block, and three
       blocks cannot fit between two data blocks that hold UW chips and the confirmation. When
       the loop takes the early frequency and no carrier block has followed the last data block,
       the data blocks seen are forgotten. The record carries the early load to frame sync.
     - ``uw_block_miss``, whose 16 fixed late bursts revision 25baa44 loses inside their UW, the
       frame sync unit test (three neither blocks after data, data before an early load) and
       ``dv/unit/fsync/uw_blocks.py``. In the floating-point receiver no
       search ended early on 24 placements drawn as in ``dv/model/coarse_window.py`` 5 to 8 bins
       off, nor on 2,000 late windows at 10 dB (1 before). ``dv/model/payload_runs.py`` (200
       draws each, noise-free, 10 dB and 4 dB) loses 0, 1 and 5 good bursts in the chain case,
       1, 0 and 2 in the window case and 0, 0 and 7 in the carrier case, against 0, 1 and 4,
       0, 0 and 1, and 0, 0 and 7 before.
   * - 65
     - A burst 6 dB weaker than the carrier payload of a failed burst in front of it, found by a
       link that holds on the payload, is lost. The UW window level, the amplitude and the lock
       floor keep the payload's level, so the UW threshold sits at the weaker burst's peak and a
       burst that is found ends ``truncated`` (29 of 32 lost and 3 ``truncated`` noise-free, 17
       lost and 2 ``truncated`` of 32 at 10 dB, both builds). The follow's floor of 1/4 of the
       nominal level would also stop the follow on a burst 12 dB weaker.
     - High
     - Every step of the follow restarts the amplitude at sqrt(2)/32 of its four half levels,
       and frame sync sets its UW window level to it on the same record. The follow's floor is
       1/16 of the nominal level, so next bursts up to 18 dB weaker still give clean blocks.
     - ``weak_next``, and ``dv/model/payload_runs.py`` in all three cases, whose lost bursts are
       the same before and after.
   * - 66
     - The preamble reference of row 48 still reports another UW rotation than the one sent. With
       the window 118 or 119 symbols in, the samples at tau of the one or two preamble symbols
       already carry the first UW chip when the coarse timing is late, which put P up to 50
       degrees off noise-free. A noisy symbol 0 far from the preamble kept every later symbol from
       being near, so P never moved (6 of 1,000 bursts at 6 dB with windows 25 to 104 symbols in,
       in the floating-point receiver). A burst with the preamble estimate took the peak's rotation
       against an NCO that had run on the estimate's frequency error since the load: a link whose
       FFT window ended 16 symbols into the preamble read rotation 1 for 0 at 6 dB, its UW peak 40
       degrees into quadrant 1 (17 of 929 such links at 6 dB in the receiver).
     - Medium
     - P measures the point one sample before tau. From tracked symbol 16 an open P that holds only
       its first symbol is set again by a symbol that is not near. A closed P takes off half of
       each loop step, as the UW's start angle sees the steps on its early chips. The load of the
       preamble estimate seeds P at the NCO's preamble point, and every burst reports its rotation
       against P (Frame sync, Reported rotation).
     - ``late_rotation_noise``, ``late_rotation``, ``rotation_early_link`` (links tracked 8 to 20
       symbols into the preamble at 6 dB) and ``dv/model/late_rotation.py``. Misses that noise on
       few preamble symbols causes remain (README, Known issues).
   * - 67
     - With the carrier ahead of the matched filter, reports read over few symbols start the
       equalizer from zero taps and keep most of the offset's ISI, and every reading sits below
       the Es/N0 sent by the filter's loss. ``esn0_hdr_offset`` read 16 of 16 ``hdr_fail``
       reports at 14 to 20 dB and 0.125 to 0.18 of the symbol rate outside the limit (3.2 dB low
       on average), ``esn0_offset`` 5 of 40 at 0.20 to 0.24, and ``uw_block_miss`` 2 of 128 short
       late bursts at 8.25 dB for 10 dB (``make test``, seed 11).
     - High
     - On the first symbol after the UW the taps are loaded from a 32-entry table of the ISI
       weights against \|f\|, scaled by the amplitude, and learn from there with steps of
       2\ :sup:`-8` and 2\ :sup:`-9`. A second table on the same index adds the filter loss
       that the taps cannot take back to the reading. Both come from
       ``rtl/demod/gen_esn0_tables.py`` (Demodulator, Amplitude, lock and Es/N0). A correction of
       the plain moments by a table of the predicted ISI power was tried in the receiver and
       dropped, because over 46 symbols the ISI power of the actual data scatters and the noise
       moment went negative.
     - ``esn0_hdr_offset`` (2 of 16 outside in ``make test``), ``esn0_offset`` (1 of 40),
       ``uw_block_miss`` (1 of 128) and ``chain_windows``, which passes, all small build at seed
       11 on 30f5db3, and the unit test's Es/N0 sweep in both builds. The ``hdr_fail`` readings
       over 46 symbols still scatter by about 0.8 dB (README, Known issues).
   * - 68
     - A payload of 0x00 or 0xFF bytes is a constant carrier that starts inside the recover gear,
       where the transition detector sees only noise flips. Their terms push the phase away from
       the point, the integrator winds up with them, and at 4 dB the phase passes 45 degrees
       before the activity gate closes. With the carrier ahead of the filter up to 0.25 of the
       symbol rate the floating-point receiver slipped 73 and 64 of 500 payloads of 0x00 and of
       0xFF bytes at 4 dB and 17 and 11 at 6 dB, and the block lost 3 of the 64 bursts of
       ``constant_edge`` (seed 11, on 415596a).
     - High
     - A recover gear symbol whose context activity is below 30 takes the track gear, the plain
       detector with the settled gains, which holds a constant carrier at its own point. The
       activity is the lock detector's, so no context bit is added (Demodulator, After the UW).
     - ``constant_edge`` (rate 1/2 at 6 dB, 0.2 to 0.25 of the symbol rate off, acquisition range
       0.25), which fails on 415596a and whose short form passes on 88d2402, its full run failing
       on one burst that the receiver also loses, ``constant_payload``, and
       ``dv/model/constant_slip.py``, which slips 6 and 22 of 500 at 4 dB and 0 and 1 at 6 dB
       after the change (Demodulator, After the UW). Slips that start before the activity falls
       remain (README, Known issues).
   * - 69
     - The preamble reference of row 66 still reported another UW rotation than the one sent on
       19 of 1,000 bursts at 6 dB with windows 105 to 119 symbols into the preamble, more than the
       noise on the tracked preamble symbols gives. A trace of the misses in the floating-point
       receiver showed three causes. P rested on a symbol 0 that noise had put 45 degrees or more
       off, with the preamble symbols after it outside the gate. P held two or three symbols when
       its score stopped it. P froze on its score and closed on the preamble, which also made most
       of the misses at 4 dB with windows 25 to 104 symbols in, where the held loop drifts.
     - Medium
     - A P that holds only its first symbol takes the next within 90 degrees, and near symbols
       are taken while the score is 4 or less. A UW found at the first candidate, which has only
       symbol 0 before it, takes r against a narrow reference with the 45-degree gate and a score
       of 0, because the wide gate lets the first UW chip into P there (Frame sync, Reported
       rotation). The frame sync context grows by the narrow reference's 21 bits.
     - ``late_rotation_noise``, ``late_rotation``, ``rotation_early_link`` and ``rotation`` in the
       small build at seed 11, and ``dv/model/late_rotation.py`` (Verification, UW rotation of
       late detections). The misses that remain with one or two preamble symbols are mostly
       noise-limited.
   * - 70
     - A ``hdr_fail`` report's Es/N0 rests on the 46 header symbols alone and scatters by about
       0.8 dB. ``holdoff_hdr_fail`` read 12.25 dB for 10 dB (burst 18, +0.125 of the symbol
       rate), and in the floating-point receiver 6 to 11 % of the readings after the header at
       6 to 20 dB (offsets up to 0.18) lay more than 1.5 dB off.
     - High
     - Data-aided sums of I(tau), Q(tau+2) and their squares over tracked preamble symbols 16 to
       95, which the offset leaves at full level and without ISI, are pooled with the data
       reading in the log domain by symbol count. Samples enter four symbols late and a rail below
       -A/2 stops the sums, so UW chips stay out (Demodulator, Preamble moments). The context
       grows by 84 bits, and with row 69's 21 bits the context store by three macros.
     - ``holdoff_hdr_fail``, ``holdoff_payload``, ``chain_runs``, ``esn0_hdr_offset`` and
       ``late_esn0_short`` pass (small build, seed 11, short form, on 7232f0a), the unit test's
       header sets check the pooled reading and the preamble sums against the receiver, and
       ``dv/model/esn0_pooling.py`` puts 0 to 0.1 % of the readings at 10 to 20 dB and 2.4 % at
       6 dB outside. ``holdoff_6db``, ``uw_block_miss`` and ``esn0_short_offset`` still miss
       (README, Known issues).
