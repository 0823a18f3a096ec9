# Spreadwing-BDM

Spreadwing-BDM is a multichannel offset-QPSK burst demodulator with a shared Viterbi and
Reed-Solomon decoder, written in SystemVerilog for one 575 MHz clock in ASAP7. The large build
serves 32 channels with interleave depth up to 8, the small build 8 channels with depth up to 4.
Both come from the same RTL through the parameters of `sw_bdm_top`.

```
 samples (AXI4-Stream, 32 bit, channel in tuser)
    |
    v
 +---------+  pull   +-------------+
 | ingest  |<------->| acquisition |  energy detector, 4:1 sums, shared 128-point FFT,
 | rings,  |         +-------------+  peak search and parabola
 | context |
 | store   |  issue (one symbol of one channel, round robin)
 +---------+------------------------+
    ^                               v
    |                        +-------------+   +-----------+
    | write-back             | timing and  |-->| frame     |--> soft rings
    +------------------------| carrier     |   | sync      |--> header and payload posts
                             +-------------+   +-----------+--> descriptors
                                                      |
                    +---------------------------------+
                    v
              +-----------+  bytes  +-----------+  reports  +----------------------+
              | Viterbi   |-------->| Reed-     |---------->| control and output   |--> reports
              | 16 ACS    |         | Solomon   |<----------| registers, PPS,      |    (AXI4-Stream,
              | lanes     |         | t=8/16    |  slot rd  | formatter            |     64 bit)
              +-----------+         +-----------+           +----------------------+
                                                                   ^  AXI4-Lite, pps_i, irq_o
```

## Features

- One sample stream for all channels, one sample per cycle in any channel order.
- Per-channel 48-bit sample counters, 256-sample rings and a loop context store, so acquisition,
  the demodulator and both decoders are built once and shared by every channel.
- Energy detection that, after a failed burst of unknown length, goes on as a chain of peak
  tests and finds the next preamble without waiting for the energy to fall, and holds off to the
  burst's own last sample where its header gave the length. A UW search classes its tracked
  blocks as data, carrier or neither. It ends early after six data blocks, or after data and then
  a returning carrier, and it holds past its last candidate while a carrier lasts, with the carrier
  loop following that carrier from one 16-symbol block to the next, each block judged by its two
  halves against their own magnitudes, so a chain link that passed on a constant run inside a
  failed payload gives way or meets the next UW itself, on the payload's carrier or a few bins
  from it. A 128-point FFT over the preamble
  with parabolic interpolation for the coarse frequency, cubic Farrow timing recovery with an
  early-late gate on staggered rails, a CORDIC derotator with an OQPSK Costas loop, a data-aided
  frequency estimate over short and then long blocks of the preamble, summed at its own phase and
  unwrapped from block to block over a coarse error of up to 16 FFT bins less a noise margin, and
  loaded before the UW when its last block reads clean, a lock detector that judges only
  modulated stretches, with the timing loop held alongside it and the carrier loop on its track
  gear there, so payloads of constant bytes decode, and an Es/N0 estimator that pools
  decision-directed moments of the data with data-aided moments of the preamble. A burst whose window opens late in its preamble (up to 119 symbols in) is
  demodulated with the loop held over the UW, and frame sync measures its frequency from the two
  halves of the UW. Frame sync reports the UW rotation of every burst against the preamble's phase,
  kept beside the loop.
- Unique-word correlation at four timing phases and all four carrier rotations, the residual
  carrier angle of the correlation applied with the rotation, time of arrival to 1/64 symbol,
  header with CRC-8.
- Firmware calls in C (`sw/src/sw_bdm_fw.c`) written against the register header
  (`sw/include/sw_bdm_regs.h`), which the testbench uses for every register access.
- K=7 Viterbi decoder with depuncturing for rates 1/2 to 7/8, Reed-Solomon (255,223) and
  (255,239) shortened, bytewise interleave depth up to 8.
- One report per burst on a 64-bit AXI4-Stream, followed by its bytes, under any output
  backpressure. AXI4-Lite registers with scheduled and free-running windows and a PPS latch.

The specification is in `doc/`: `burst_format.rst` (the burst and its codes) and `interface.rst`
(ports, registers, reports, reset). `doc/design/` describes each unit and
`doc/design_review.rst` the review of the plan.

## Running

```
make test BUILD=small SEED=11     # unit tests and top-level tests
make coverage BUILD=small         # line, branch and cover point report from the tests' data
make lint BUILD=small             # Verilator -Wall and slang, RTL with its bound checkers
make elab BUILD=small             # Yosys structural check
make formal                       # SymbiYosys proofs
make mutants                      # deliberate one-line faults against their tests
make synth BUILD=large            # ASAP7 synthesis and slow-corner timing
make gls BUILD=small GLS_TEST=clean   # whole synthesized netlist under a top-level test
make gls-unit-vit BUILD=small     # one unit's synthesized netlist under its unit bench
make gls-reset BUILD=small        # synthesized netlist leaving reset from X, in Icarus
make pnr BUILD=small SYN_TOP=sw_ingest   # layout of one unit alone, with its check
make per BUILD=small              # packet error rate against the floating-point receiver
make per-bracket BUILD=small      # the same with 200 bursts either side of each rate's 1 % point
```

The tests need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, ccache, a C compiler,
and Python 3 with numpy, galois and reedsolo. `.ci/run` installs the Python packages in a virtual
environment and runs lint and elab on both builds, the small build's tests, the coverage report
from those tests, the proofs and the mutants, in three lanes side by side. The tests are built with coverage, so `make
coverage` after `make test` only merges and reports.

Top-level tests that fail on the current design stay in `make test` and are listed in
`dv/tests/known_issues.txt`, each with the keys of the errors it is expected to give and the
reason. `make test` holds each of them to exactly those errors and prints `KNOWN ISSUE <test>`
with what was waived. Their model comparisons and RS codewords are checked like any other test's
(Verification, Known issues).

Some runs are too long for CI and run by name only: `make top-full_load`, `make top-latency_worst`,
the full `make top-toa_rms` and `make top-toa_offset` (`make test` runs each with 16 bursts per
Es/N0), the full `make top-late_4db` (`make test` runs 3 of its 8 rounds), the full `make top-chain_sweep` (756 pairs,
of which `make test` runs 18), `make top-holdoff_spacing` (8 pairs per channel, 2 in `make test`),
the full chain tests `make top-chain_runs`, `top-chain_runs_end`, `top-chain_carrier` and
`top-chain_windows` (`make test` runs 1 or 2 of their 4 rounds), the full `make top-carrier_handover` (16 pairs,
of which `make test` runs the 6 its case file marks), the full `make top-uw_block_miss` (16 cases and
512 late bursts, of which `make test` runs 8 and 128, and 16 fixed late bursts in both), the full
`make top-weak_next` (32 pairs, of which `make test` runs one round of 8), the full `make
top-esn0_short_offset` (192 bursts, 64 in `make test`), the full `make top-rotation_early_link`
(64 cases, 8 in `make test`) and `make per`. The netlist simulations (`make
gls`, `make gls-unit-<unit>`, `make gls-reset`) run on the netlist of `make synth` for the same
build, outside CI. `make test` runs `per_short`, a 32-burst subset of the packet error rate
comparison.

The register header for firmware is `sw/include/sw_bdm_regs.h`. The firmware calls written against
it (`sw/include/sw_bdm_fw.h`, `sw/src/sw_bdm_fw.c`) are plain C99, and every top-level test makes
its register accesses through them over DPI-C.

## Measured results

All figures are for seed 11. The released RTL is that of this revision. Revision 415596a is the
one before the preamble moments of the Es/N0 reading, the track gear of the carrier loop on
constant stretches and the narrow rotation reference, so rows taken on it say so; its timing,
acquisition, Viterbi and RS decoder are those of the released RTL. Revision 88d3688 is the
one before the third non-data block of the second early UW miss, the level restart of the carrier
follow, the UW rotation reference for every burst, the seeded Es/N0 taps with the filter loss and
the registered candidate of the UW peak fit, so rows taken on it say so. Revision 9c79543 is the
one before the early start of the carrier follow and the signed compare of the early load limit
(the early frequency on symbol 49 is now taken only from 2 bins off, as the demodulator notes give
it), so rows taken on it say so. Revision ecf3108 is the
one before the UW search rules for links on payload runs (data, carrier and neither blocks, the
hold past the last candidate) and the preamble estimate on short blocks, so rows taken on it
describe the frame sync and demodulator before those changes and say so. Revision 7a70d8a is the
one before the six-block preamble estimate and the Es/N0 moments' input register, and revision
11fabef the one before the equalized Es/N0 moments, which changed the demodulator and widened the
loop context, the UW rotation reference, the timing loop's rounding and hold, and the amplitude
average over 64 preamble symbols.

| Result | Figure | Measured by |
|---|---|---|
| Unit tests (acquisition, demodulator, CORDIC, timing loop, frame sync, Viterbi, RS) | pass | `make unit-<unit> BUILD=small SEED=11` |
| Top-level tests in `make test`, from one channel to all channels, with the RS cross-check and the model comparison | 67 pass, among them `constant_edge`, `esn0_hdr_fail`, `rotation_late_6db`, `holdoff_hdr_fail`, `holdoff_payload`, `chain_runs`, `esn0_hdr_offset` and `late_esn0_short`; the 5 listed known issues each give exactly their listed errors (`recover_alone`, `holdoff_6db`, `esn0_offset`, `uw_block_miss`, `esn0_short_offset`); every unit bench passes and the 21 model comparisons pass; 28 min 15 s with `JOBS=6`, everything rebuilt, beside a layout and other runs, on d5cad11, whose RTL and tests are those of this revision | `make test BUILD=small SEED=11`, in `.ci/run` |
| TOA RMS error, 64 bursts each at 6 and 10 dB, timing offsets over a whole symbol | 1.393/64 symbol at 6 dB (limit 2.27/64), 0.981/64 at 10 dB (limit 1.43/64); on d5cad11, whose RTL is that of this revision | `make top-toa_rms BUILD=small SEED=11` |
| TOA RMS error with the carrier ahead of the matched filter, 64 bursts each at 6 and 10 dB, offsets evenly over the whole range up to 0.25 of the symbol rate | 1.958/64 symbol at 6 dB (limit 2.27/64), 1.303/64 at 10 dB (limit 1.43/64); above 0.125 of the symbol rate about 1.65/64 at 10 dB (octants 1.42 to 1.86), beyond the limit; the run fails because 1 of the 64 bursts at 6 dB (burst 62) ends `rs_fail`, and the floating-point receiver fails the same burst (`per.py counts` passes: 1 and 1 of 128 failed, TOA RMS 1.66 against 1.62, difference 0.38/64); on d5cad11, whose RTL is that of this revision | `make top-toa_offset BUILD=small SEED=11` |
| TOA bit-identical alone, under full load on every other channel and under output stalls | identical reports | `make top-identity BUILD=small SEED=11` |
| Frequency and timing sweep over the whole acquisition range, clean, 10 dB and 6 dB | every clean and 10 dB burst decodes, 6 dB failures within the model's bound | `make top-sweep BUILD=small SEED=11` |
| Scheduled windows opening 0 to 119 symbols into the preamble, both edges of the range, clean, 10 dB and 6 dB, 112 bursts | every burst `ok` with every byte right, TOA RMS 0.987/64 symbol at 10 dB, no 6 dB failure in the block or the model | `make top-late_window BUILD=small SEED=11` |
| Late against on-time windows at 4 dB, lost headers compared with a 95 % Newcombe interval | 0 of 128 late and 0 of 128 on time (interval -2.9 % to +2.9 %), passes; one burst 119 symbols in ends `truncated` with its header kept. On the same bursts the floating-point receiver loses 0 and 1 headers, and the comparison passes (`per.py counts --noisy-only`); on d5cad11, whose RTL is that of this revision | `make top-late_4db BUILD=small SEED=11` |
| Constant payloads at the edge of the range, 64 rate 1/2 bursts at 6 dB of 0x00 or 0xFF bytes, 0.2 to 0.25 of the symbol rate off | short form (16 bursts): every burst `ok` on d5cad11, against 2 `rs_fail` on 415596a; full run on 88d2402, whose carrier loop is that of this revision: fails on burst 19 (0xFF, -0.2498 of the symbol rate), which the floating-point receiver loses too, 63 of 64 `ok` (Known issues) | `make top-constant_edge BUILD=small SEED=11` |
| Es/N0 of `hdr_fail` reports, 6 to 20 dB and noise-free, offsets up to 0.18 ahead of the filter, on-time and late windows | short form (32 reports): every reading within the limit on d5cad11, against 2 outside on 415596a; full run (128 reports) on 415596a only: 7, 12 and 5 outside at seeds 11, 12 and 13 | `make top-esn0_hdr_fail BUILD=small SEED=11` |
| UW rotation at 6 and 5 dB with windows 25 to 119 symbols into the preamble | short form (48 bursts): every rotation right on d5cad11; full run (256 bursts) on 415596a only: 3, 8 and 4 wrong at seeds 11, 12 and 13, all with windows 105 to 119 symbols in, where the receiver with the narrow reference reads 2, 2 and 0 wrong on the same samples (Known issues) | `make top-rotation_late_6db BUILD=small SEED=11` |
| Full load, every channel at 512 ksym/s, minimum guard | no sample dropped, 24 reports, worst latency 1,003 cycles, TOA RMS 0.781/64 symbol at 12 dB (limit 1.136/64), small build; on d5cad11, whose RTL is that of this revision | `make top-full_load BUILD=small SEED=11` |
| Full load, every channel at 512 ksym/s, minimum guard | passes: no sample dropped, 96 reports, worst latency 1,164 cycles, TOA RMS 0.970/64 symbol at 12 dB (limit 1.136/64), large build; on 88d3688 | `make top-full_load BUILD=large SEED=11` |
| Worst-case report latency, every channel ending a rate 7/8, I = 8, k' = 223 burst together, 64 ksym/s at the end | 7,801 cycles against 23,000, large build; on 88d3688 | `make top-latency_worst BUILD=large SEED=11` |
| PER 1 % crossing, 200 bursts at each point, two points per inner rate around the crossing | within 0.5 dB at every inner rate, block against receiver on the same bursts: 1/2: 3.74 dB against 3.90, 2/3: 4.28 against 4.52, 3/4: 4.65 against 4.59, 5/6: 5.60 against 5.61, 7/8: 6.21 against 6.08; rate 1/2 from its two bracket points alone (4 and 2 block failures against 5 and 2); 56 min; on 415596a, before the track gear on constant stretches, which also acts on some symbols of random payloads, so not on the released RTL | `make per-bracket BUILD=small SEED=11` |
| PER 1 % crossing, block against the floating-point receiver on the same bursts, 40 bursts per point | within 0.19 dB at every inner rate (1/2: 2.16 dB both, 2/3: 4.07 against 3.88, 3/4: 4.87 against 4.91, 5/6: 6.44 against 6.40, 7/8: 6.88 against 6.85), target 0.5 dB, on an earlier revision, before the early UW miss and the lock activity gate | `make per BUILD=small SEED=11 PER_BURSTS=40` |
| Early UW miss at the lowest PER point, rate 1/2 at 2 dB, 200 bursts | no UW miss on any channel (`CH_UW_MISS` 0), so no search ended early; 33 of 200 failed, 32 in the receiver, model comparison passes; on 7a70d8a | `make run-per-0_8 BUILD=small SEED=11 PER_BURSTS=200` |
| Early UW miss on real bursts in the floating-point receiver | none of 6,000 searches at 2 dB (three seeds) and none at the lowest point of each other inner rate (1,000 each) ended early; the two searches it ended were links on a failed burst's payload | `dv/model/early_end.py` (Verification, Early UW miss on real bursts) |
| Chain sweep in full, 756 pairs (every 8 symbols of the link's phase and each symbol from 12 to 24 preamble symbols in the window, failed burst 20 dB stronger, equal and 10 dB weaker, noise-free, 10 and 6 dB, centre and both edges) | fails on Es/N0 alone: all 756 good bursts decode; 15 `hdr_fail` reports read Es/N0 outside the tolerance (11 sent at 6 dB, 4 at 10 dB); 3,041 s; on 9c79543 | `make top-chain_sweep BUILD=small SEED=11` |
| Good bursts behind `hdr_fail` bursts, found by a chain link whose FFT window holds 20 to 50 of their preamble symbols, noise-free and at 10 dB | full run: 0 of 64 good bursts lost, 33 of them drawn with a coarse error above 1.1 bins; on 9c79543 | `make top-chain_coarse BUILD=small SEED=11` |
| Hold-off spacing in full, 64 pairs (noise-free, thresholds 0 and 1, good bursts 272 to 313 symbols after a failed one, thresholds 2N and 3N) | passes, every good burst `ok`; 341 s; on 9c79543 | `make top-holdoff_spacing BUILD=small SEED=11` |
| Full chain tests, small build (32 pairs each, 16 in `carrier_handover`), noise-free and at 10 dB | every good burst decodes in `chain_runs`, `chain_runs_end`, `chain_carrier`, `chain_windows`, `chain_run_window` and `carrier_handover`, rotation right in `carrier_handover`; `chain_runs` and `chain_carrier` fail on one `hdr_fail` Es/N0 reading each (Known issues); in the large build `carrier_handover` passes and `chain_carrier` decodes every good burst with the same Es/N0 reading; on 9c79543 | `make top-chain_runs BUILD=small SEED=11` and likewise |
| Line and branch coverage, unit and top-level tests merged | 99.6 % lines, 98.9 % branches, every test-plan cover point seen, small build, from the data of `make test`; the demodulator is lowest with 99.0 % and 96.8 % | `make coverage BUILD=small SEED=11`, in `.ci/run` on cc3ab0f, whose RTL and tests are those of this revision |
| Line and branch coverage, large build | 99.5 % lines, 98.8 % branches, every unit above 98.9 % of lines and the demodulator lowest with 96.4 % of branches, every test-plan cover point seen, with the short form of each test; the target failed then only because `unit-demod` failed in the large build, which passes at seed 11 since the floating-point receiver's NCO start and amplitude order were mended (on c52ad45, whose RTL is 415596a's). The 10 tests then listed as known issues are not part of the figure; on 88d3688, not re-run | `make coverage BUILD=large SEED=11 SHORT=1` |
| Proofs | 18 tasks of 6 proofs pass (proofs and covers), the ingest ring proof bounded at 28 cycles | `make formal`, in `.ci/run` on cc3ab0f |
| Mutants, 30 deliberate one-line faults | 29 killed, M27 among them by the demodulator bench's check of the plain Es/N0 set over the first symbols after the UW, and 1 waived (M03, whose extra loop pass writes an index out of range and leaves the logic unchanged) | `make mutants`, in `.ci/run` on cc3ab0f |
| CI on a clean clone with an empty `HOME` | pass in 21 min 20 s with the lanes side by side (`make test` 1,263 s and the mutants 1,260 s at the lowest priority), with no other job on the machine | `.ci/run` on cc3ab0f, whose RTL and tests are those of this revision |
| Large build before placement | 675,615 cells, 150,375 um2, 206 macros; every path meets 575 MHz at the slow corner, the worst with +140 ps (frame sync, UW peak fit), then the ingest's sample counters with +155 ps; 31 min with `NUM_CORES=3`, beside the small build's run; on d7b98fc, whose RTL is that of this revision | `make synth BUILD=large` |
| Small build before placement | 534,362 cells, 89,155 um2, 94 macros; every path meets 575 MHz at the slow corner, the worst with +106 ps (frame sync, UW peak fit); 26 min with `NUM_CORES=3`, beside the large build's run; on d7b98fc, whose RTL is that of this revision | `make synth BUILD=small` |
| Viterbi netlist under the Viterbi unit bench | pass, 48 bursts, 228,247 cycles, 132.7 Msteps/s | `make gls-unit-vit BUILD=small SEED=11`, on the netlist of `make synth BUILD=small` on 415596a, whose Viterbi decoder is that of the released RTL |
| RS decoder netlist under the RS unit bench | pass, 93 reports, 177 codewords | `make gls-unit-rs BUILD=small SEED=11`, on the netlist of `make synth BUILD=small` on 415596a, whose RS decoder is that of the released RTL |
| Demodulator netlist under the demodulator unit bench | pass, two sets of 8 bursts, one per channel | `make gls-unit-demod BUILD=small SEED=11`, on the netlist of an earlier revision, not rerun on the released RTL |
| Frame sync netlist under the frame sync unit bench | pass, 264 bursts, 1,298,973 cycles | `make gls-unit-fsync BUILD=small SEED=11`, on the netlist of an earlier revision, not rerun on the released RTL |
| Netlist leaving reset from X (Icarus), flops against the RTL's reset values (Yosys) | pass on the whole small build: every output known at the end of reset and for 64 idle cycles; of 68,019 flops, the 5,633 that the RTL reset sets leave it with the RTL's value (3,074 of them named differently by synthesis, 109 of those in registers that the reset sets alike), and 60,399 stay unknown from X; 2 min 44 s and 6.1 GB | `make gls-reset BUILD=small` |
| Whole netlist under the `clean` top-level test (Verilator, after Yosys flattens the cells into the netlist's modules) | pass: 3 bursts, every report, payload and measurement within the scoreboard's limits, log and codewords identical with the RTL's under the same seed; 41 min for the netlist testbench's build and run with `JOBS=3` on a shared machine, 6.9 GB, after 5 min of flattening | `make gls BUILD=small GLS_TEST=clean SEED=11 JOBS=3` |
| Layout of `sw_uw_correlator` alone, large build, with its sums over two stages | not finished: after global routing setup +232 ps at WC (TNS 0), the worst path in the quantizer and no longer an adder tree, hold +19 ps at BC, no routing overflow; 43,484 cells after synthesis, 10,217 um2, 42 % utilization; detailed routing was stopped in its second pass (15.5 GB peak), so the layout did not finish and the routed check has not run. Fourth attempt, the first with the ports' driving cell and load. The third, before the split, failed setup at WC by -10.6 ps after global routing on a first-half adder tree | `make pnr BUILD=large SYN_TOP=sw_uw_correlator NUM_CORES=2` |
| Layout of `sw_esn0` alone (the demodulator's Es/N0 path, with the plain and equalized moment sets) | passes: routed, 0 DRC violations, setup +134 ps at WC, hold +15 ps at BC; 10,940 cells, 1,415 um2, 44 % utilization, 3.7 GB peak, 44 min, with the ports' driving cell and load, on ecf3108 | `make pnr BUILD=large SYN_TOP=sw_esn0 NUM_CORES=2` |
| Layout of `sw_esn0_moments` alone (the Es/N0 moments with the LMS equalizer, the demodulator's worst path after synthesis) | fails by 23 ps: routed, 0 DRC violations, setup -23 ps at WC (TNS -96 ps) from the `taps_i` port through the equalized Q rail's sum, hold +12 ps at BC; 29,273 cells, 3,661 um2, 8.9 GB peak, 1 h 15 min, with the ports' driving cell and load, on 415596a. The same block passed on ecf3108 (+39 ps), before the seeded taps. The sum has since been put on one carry chain and was not laid out again | `make pnr BUILD=large SYN_TOP=sw_esn0_moments NUM_CORES=2` |
| Layout of `sw_acq_fft` alone (the acquisition's 128-point FFT with its line macros) | fails by 17 ps: routed, 0 DRC violations, setup +60 ps at WC, hold -17 ps at BC (TNS -402 ps) on the write data of a line macro; 51,939 cells, 7,149 um2, 14.7 GB peak, 1 h 45 min, with the ports' driving cell and load, on 415596a, whose acquisition is that of the released RTL. First attempt | `make pnr BUILD=large SYN_TOP=sw_acq_fft NUM_CORES=2` |
| Layout of `sw_rs_bm` alone (the RS decoder's Berlekamp-Massey unit) | passes: routed, 0 DRC violations, setup +381 ps at WC, hold +16 ps at BC; 24,328 cells, 3,610 um2, 44 % utilization, 7.8 GB peak, 44 min, with the ports' driving cell and load, on dcf906c, whose RS decoder is that of the released RTL | `make pnr BUILD=large SYN_TOP=sw_rs_bm NUM_CORES=2` |
| Layout of `sw_rs_chien` alone (the RS decoder's Chien search and Forney unit) | passes: routed, 0 DRC violations, setup +361 ps at WC, hold +17 ps at BC; 13,451 cells, 1,902 um2, 43 % utilization, 4.7 GB peak, 40 min, with the ports' driving cell and load, on dcf906c, whose RS decoder is that of the released RTL | `make pnr BUILD=large SYN_TOP=sw_rs_chien NUM_CORES=2` |
| Layout of `sw_rs_syndrome` alone (the RS decoder's syndrome unit, with its RAM macro) | fails by 2 ps: routed, 0 DRC violations, setup +106 ps at WC, hold -2 ps at BC (TNS -5 ps); 11,572 cells with 10 macros, 4,397 um2, 42 % utilization, 5.7 GB peak, about 30 min, with hold repaired to zero as for `sw_ingest`, on the released RTL. Second attempt. The first, with the usual 20 ps hold margin, stopped in clock tree synthesis when hold repair reached its buffer limit with -30.9 ps left on the macro's write data inputs | `make pnr BUILD=large SYN_TOP=sw_rs_syndrome NUM_CORES=2` |
| Layout of `sw_vit_acs` alone (the Viterbi decoder's 16 ACS lanes with their metric RAM) | passes: routed, 0 DRC violations, setup +161 ps at WC, hold +9 ps at BC; 13,107 cells after synthesis with 3 macros, 2,859 um2, 44 % utilization, 5.7 GB peak, 50 min, with the ports' driving cell and load, on df0f3b3, whose Viterbi decoder is that of the released RTL | `make pnr BUILD=large SYN_TOP=sw_vit_acs NUM_CORES=2` |
| Layout of `sw_farrow` alone (the demodulator's cubic Farrow filter) | passes: routed, 0 DRC violations, setup +159 ps at WC, hold +15 ps at BC; 26,486 cells, 3,379 um2, 42 % utilization, 7.7 GB peak, 47 min, on df0f3b3, whose Farrow filter is that of the released RTL | `make pnr BUILD=large SYN_TOP=sw_farrow NUM_CORES=2` |
| Layout of `sw_cordic` alone (the demodulator's CORDIC) | passes: routed, 0 DRC violations, setup +401 ps at WC, hold +15 ps at BC; 9,112 cells, 1,300 um2, 43 % utilization, 3.4 GB peak, 15 min, on df0f3b3, whose CORDIC is that of the released RTL | `make pnr BUILD=large SYN_TOP=sw_cordic NUM_CORES=2` |
| Layout of `sw_carrier_loop` alone (the demodulator's carrier loop with the preamble estimate and the carrier follow) | passes: routed, 0 DRC violations, setup +28 ps at WC, hold +17 ps at BC; 11,503 cells after synthesis, 1,571 um2, 44 % utilization, 4.3 GB peak, 21 min, on 25baa44. Second attempt, after the saturating add took its overflow from the sum's top bits; the first missed setup by 8 ps on the `freq_i` port path | `make pnr BUILD=large SYN_TOP=sw_carrier_loop NUM_CORES=2` |
| Layout of `sw_uw_peak` alone (frame sync's UW peak fit, the whole block's worst path after synthesis) | fails by 68 ps: routed, 0 DRC violations, setup -68 ps at WC (TNS -1,401 ps), hold +15 ps at BC; 23,365 cells, 2,968 um2, 44 % utilization, 6.7 GB peak, 29 min, on 63eceed. Second attempt, after the candidate's select was registered; the first missed by 102 ps (Known issues) | `make pnr BUILD=large SYN_TOP=sw_uw_peak NUM_CORES=2` |
| Layout of `sw_soft_quantizer` alone (the demodulator's amplitude and soft decisions, with the follow's level restart) | passes: routed, 0 DRC violations, setup +352 ps at WC, hold +16 ps at BC; 4,565 cells, 572 um2, 42 % utilization, 2.0 GB peak, 7 min, on d71a1ef | `make pnr BUILD=large SYN_TOP=sw_soft_quantizer NUM_CORES=2` |
| Layout of `sw_timing_loop` alone (the demodulator's timing loop) | passes: routed, 0 DRC violations, setup +293 ps at WC, hold +19 ps at BC; 1,886 cells, 229 um2, 46 % utilization, 1.6 GB peak, 4 min, on d71a1ef | `make pnr BUILD=large SYN_TOP=sw_timing_loop NUM_CORES=2` |
| Layout of `sw_lock_detector` alone (the demodulator's lock detector) | passes: routed, 0 DRC violations, setup +45 ps at WC, hold +19 ps at BC; 1,728 cells, 211 um2, 46 % utilization, 1.4 GB peak, 4 min, on 7055b65 | `make pnr BUILD=large SYN_TOP=sw_lock_detector NUM_CORES=2` |
| Layout of `sw_fsync_header` alone (frame sync's header decode and CRC) | passes: routed, 0 DRC violations, setup +471 ps at WC, hold +15 ps at BC; 3,242 cells, 426 um2, 43 % utilization, 1.8 GB peak, 5 min, on 7055b65 | `make pnr BUILD=large SYN_TOP=sw_fsync_header NUM_CORES=2` |
| Layout of `sw_uw_timing` alone (frame sync's TOA assembly) | passes: routed, 0 DRC violations, setup +153 ps at WC, hold +16 ps at BC; 3,937 cells, 499 um2, 44 % utilization, 1.9 GB peak, 6 min, on 7055b65 | `make pnr BUILD=large SYN_TOP=sw_uw_timing NUM_CORES=2` |
| Layout of `sw_report_formatter` alone (the report formatter) | passes: routed, 0 DRC violations, setup +418 ps at WC, hold 0 ps at BC; 4,555 cells, 658 um2, 42 % utilization, 2.3 GB peak, 10 min, on 2aba1cc, with hold repaired to zero. Second attempt; the first stopped in clock tree synthesis at the hold repair's buffer limit | `make pnr BUILD=large SYN_TOP=sw_report_formatter NUM_CORES=2` |
| Layout of `sw_vit_traceback` alone (the Viterbi traceback) | fails by 1 ps: routed, 0 DRC violations, setup +521 ps at WC, hold -1 ps at BC; 1,218 cells, 168 um2, 47 % utilization, 1.3 GB peak, 3 min, on 2aba1cc, with hold repaired to zero. Second attempt; the first stopped at the hold repair's buffer limit (Known issues) | `make pnr BUILD=large SYN_TOP=sw_vit_traceback NUM_CORES=2` |
| Layout of `sw_rs_writeback` alone (the RS decoder's write-back) | fails by 1 ps: routed, 0 DRC violations, setup +476 ps at WC, hold -1 ps at BC; 1,328 cells, 217 um2, 49 % utilization, 1.4 GB peak, 5 min, on 2aba1cc, with hold repaired to zero. Second attempt; the first stopped at the hold repair's buffer limit (Known issues) | `make pnr BUILD=large SYN_TOP=sw_rs_writeback NUM_CORES=2` |
| Layout of `sw_ingest` alone, small build, with its RAM macros | not finished: with 25 % utilization and 5 um macro halos, on aa1f709 with 30 context macros, global routing has no overflow and setup +29.7 ps at WC and hold +0.12 ps at BC after its repair, 36,363 cells, 10,542 um2; detailed routing was stopped at 20 % of its first pass at 19.3 GB, so there is no routed check. Sixth attempt. Earlier, at 40 % and 30 % with 2 um halos and the ports' driving cell and load, global routing overflowed (65 and 835). The best routed attempt, without port drive or load, had 0 DRC violations and setup +117 ps, and missed hold at BC by -4 ps | `make pnr BUILD=small SYN_TOP=sw_ingest NUM_CORES=4 JOBS=2` |

`make pnr BUILD=small` is the layout of the whole small build. It needs a machine with well over
24 GB and has not been run. Twenty blocks were laid out alone instead (a twenty-first, `sw_acq_step`, stopped before routing), with the block's constraints
and check, as the rows above show (Synthesis and timing, Layout).

## Known issues

- After `hdr_fail` or a UW miss the chain of peak tests finds the next burst (Interface, Detection
  after a failed burst). A link can pass its peak test on a run of 0x00 or 0xFF bytes in a failed
  payload, or on a payload that is a carrier to its end, and the UW search then ends, or holds and
  follows the carrier, so that the next burst is still found. The follow reaches about 4 FFT bins,
  so a next burst further off on another carrier can still be lost. A next burst weaker than the
  carrier in front of it is found, because every step of the follow restarts the amplitude and the
  UW window level from the carrier it follows. In the
  floating-point receiver (`dv/model/payload_runs.py`, 200 draws per column, noise-free, 10 dB and
  4 dB) good bursts are lost 0, 0 and 7 times behind a payload that is a carrier to its end, 0, 1
  and 4 times behind a run that a link of the chain reaches and 0, 0 and 1 times behind a run that
  a window opens on, some of those at 4 dB on their own. Behind runs 6 to 9 of the 200 kept good
  bursts report another UW rotation than the one sent, most of them found past the last candidate
  by a link that held on the run. Rarely (3 of 4,000 draws of `dv/model/chain_sweep.py`) a link
  whose FFT window ends fewer than 7.5 symbols into the next preamble passes, and that burst is
  lost too.
- A `hdr_fail` report's Es/N0 pools the data moments of its 46 header symbols with data-aided
  moments over up to 80 tracked preamble symbols (Demodulator, Preamble moments). In the
  floating-point receiver 0 to 0.1 % of such readings at 10 to 20 dB and 2.4 % at 6 dB (offsets up
  to 0.18 of the symbol rate, carrier ahead of the filter) lie more than 1.5 dB off
  (`dv/model/esn0_pooling.py`, 1,000 bursts per point, on 7232f0a). At 6 dB the header's decision
  errors still raise the reading, and `holdoff_6db` reads burst 4 at 8.25 dB for 6 dB. A burst
  detected late in the preamble has fewer preamble symbols to pool. `esn0_hdr_fail` (32 such
  reports at 6 to 20 dB, on-time and late windows, offsets up to 0.18) reads every report within
  the limit in `make test`, where it read 2 of 32 outside on 415596a (20 dB, late windows). Its
  full run of 128 reports read 7, 12 and 5 outside at seeds 11, 12 and 13 on 415596a and was not
  repeated since.
- Short bursts detected late have few preamble symbols before the UW, so their reading rests mostly
  on the data moments after the restart, which run through the recover gear's phase wander.
  `late_esn0_short` passes in `make test`, but `uw_block_miss` burst 75 and `esn0_short_offset`
  burst 60 (window 94 symbols in, too few preamble symbols to pool) read 8.25 dB for 10 dB. In the
  receiver 1.4 % of short late bursts at 10 dB (windows 50 to 119 symbols in,
  0.05 to 0.1 of the symbol rate) read more than 1.5 dB off, against 2.0 % without the preamble
  moments.
- A decision-directed estimate reads high at low Es/N0 by itself, about 1 dB at 4 dB and 0.4 dB at
  6 dB for the plain moments, because wrong decisions fold noise into the signal term. The
  demodulator bench's 4 dB channels therefore read up to the limit: channel 6 of its third set
  reads 5.50 dB for 4 dB (`make unit-demod BUILD=small SEED=11`). A correction of that bias by the
  reading would be the next step.
- A payload of 0x00 or 0xFF bytes is a constant carrier. A few symbols into such a stretch the
  carrier loop's recover gear changes to the plain detector with the track gear's gains
  (Demodulator, After the UW), so the stretch keeps its phase. A stretch whose phase is already far
  off when it starts can still slip a quadrant and end `rs_fail`. In the floating-point receiver,
  with the carrier ahead of the filter up to 0.25 of the symbol rate, 6 of 500 payloads of 0x00
  bytes and 22 of 500 of 0xFF bytes slipped at 4 dB (73 and 64 before the change), and 0 and 1 at
  6 dB (17 and 11 before) (`dv/model/constant_slip.py`, seed 11, on b6c7509). The full
  `make top-constant_edge` (64 bursts, rate 1/2 at 6 dB, 0.2 to 0.25 of the symbol rate off)
  fails on one of them, burst 19, which the receiver loses too; its short form in `make test`
  passes (seed 11, on 88d2402). The timing loop holds on a constant stretch, as the lock surplus
  does, and tau moves there at the held integrator. In the demodulator unit test it ends the
  constant runs within 0.16 sample in the small build and within 0.29 sample after up to 16,326
  symbols in the large build.
- The full chain sweep (`make top-chain_sweep`), on the revision whose load test read the last
  block at 0.48 of a clean one, decodes all 756 good bursts, as the floating-point
  receiver does, but fails on Es/N0 readings. 27 `hdr_fail` reports (19 at 6 dB, 8 at 10 dB) read
  outside the 1.5 dB tolerance, as in the entry on `hdr_fail` reports above, and so does one good
  burst, 1375 on channel 5 (6 dB, k' = 3, detected about 50 symbols into its preamble without the
  preamble estimate), which reads 4.25 dB. That reading has not been traced. The short sweep in
  `make test` passes. The full sweep has not been run since the preamble moments, which now pool
  into every `hdr_fail` reading.
- `recover_alone` fails. A good burst after a `hdr_fail` burst at minimum guard decodes exactly,
  but a link of the chain detects it at another point than after silence, so its frequency
  differs by 10 Hz at seed 11, and its preamble moments cover other symbols, so its Es/N0 reads
  9.50 dB against 9.75 dB alone. The specification allows both. The burst
  after a carrier drop, held off to the dropped burst's last sample, matches its report after
  silence. The identity target concerns other channels' load and backpressure, which `identity`
  checks.
- A burst detected late enough to miss the preamble frequency estimate (more than 24 symbols into
  the preamble) gets its frequency from the two halves of the UW instead, applied with the residual
  angle, so its header no longer starts with the walk across the UW (up to about 30 degrees). The
  UW estimate is taken at the candidate's timing phase, up to an eighth of a symbol from the true
  instant, and the UW pattern's cross-rail terms then bias it by up to about 8 degrees of phase and
  6.8e-4 cycle per symbol (Frame sync, UW frequency estimate). Interpolating it to the parabola's
  fine offset would remove that. At 4 dB the late windows lost 0 of 128 headers against 0 of 128
  on time (95 % interval of the difference -2.9 % to +2.9 %), on the revision before the last
  carrier loop change, and the short run of `make test` on the final RTL loses 0 of 48 against 1
  of 48, so the bias costs nothing measurable there.
- With detection 105 to 119 symbols into the preamble the first UW chips still update the carrier
  loop on the preamble symbols. The UW frequency estimate takes out most of that phase ramp, and
  the demodulator's late sweep passes in both builds (`make late-sweep`), but such a burst can
  still leave the UW with up to 1.75e-3 cycle per symbol of frequency error, which the recover
  gear then takes out.
- Frame sync reports the UW rotation of every burst against the preamble's phase, kept beside the
  carrier loop and opened again at the NCO by the load of the preamble estimate, so neither the
  loop's turn on the first UW chips nor the drift on the estimate's frequency error changes it.
  With few preamble symbols before the UW and much noise the reference can still be more than
  45 degrees off, because each symbol's phase is that noisy. In the floating-point receiver
  (`dv/model/late_rotation.py`, 1,000 bursts each, seed 11, on 13be717) bursts detected 105 to
  119 symbols into the preamble report another rotation than the one sent in 2.8 % of cases at
  4 dB, 1.0 % at 6 dB, 0.1 % at 10 dB and never noise-free, bursts detected 25 to 104 symbols in
  in 1.4 % at 4 dB and never at 6 dB, and bursts with the preamble estimate in 0.2 % at 4 dB and
  never at 6 dB. A mean over the same tracked preamble symbols with the true carrier removed
  misses 0.3 % at 6 dB with windows 105 to 119, so part of the rest is not noise-limited. The
  payload, TOA and frequency are not affected, because the carrier preset takes the rotation of
  the UW peak. The full `make top-rotation_late_6db` (256 bursts at 6 and 5 dB) failed on 415596a
  with 3, 8 and 4 wrong rotations at seeds 11, 12 and 13, all with windows 105 to 119 symbols in;
  the receiver with the narrow reference reads 2, 2 and 0 of them wrong on the same samples, and
  the full run was not repeated on the block since. Its short form passes in `make test`.
- With the carrier ahead of the matched filter, the equalizer's taps start from the ISI weights
  that the loop frequency predicts and the reading adds back the filter's loss (Demodulator,
  Amplitude, lock and Es/N0), but readings near the band edge still miss the tolerance. At 0.24 of
  the symbol rate the eye is nearly closed, 0.5 % of the plain decisions are wrong without noise
  and 0.8 % at 20 dB, and each wrong chip next to an equalized sample leaves about twice its tap on
  it. The full `esn0_offset` run reads 4 of its 96 bursts outside the limit, all at 0.24 and every
  one of them low: 17.50 and 18.00 dB for 20 dB, 17.25 dB for 19.25 dB and 17.50 dB for a
  noise-free burst, with every payload decoded (seed 11, on 30f5db3), and the short run in
  `make test` reads burst 23 at 17.50 dB for 20 dB. In the floating-point receiver 133 of 250
  bursts at 0.24 and 20 dB read outside, 1.71 dB low on average (`dv/model/esn0_margin.py`). Taking
  the later chips' regressors from feedback decisions, each made after the ISI of the chips just
  before it is taken off, brought that to 0 of 250 and the full `esn0_offset` run to 0 of 96, but
  it also raised the demodulator bench's 4 dB reading to 5.75 dB, outside the limit, so it is not
  in this release; the low-Es/N0 bias correction above has to come first. `esn0_hdr_offset`
  passes in `make test` with the preamble moments; its full run was not repeated. The demodulator
  unit test's `+esn0_sweep` at 0.125 passes from 12 to 24 dB in both builds. No test of the suite
  draws a constant payload at these offsets, whose taps freeze where the activity gate closes.
- With the carrier ahead of the matched filter `make top-toa_offset` measures a TOA RMS error
  within the limit over the whole acquisition range (1.257/64 symbol at 10 dB against 1.43/64,
  1.915/64 at 6 dB against 2.27/64), but not at every offset. Above 0.125 of the symbol rate it is
  1.58/64 at 10 dB, and 2.64/64 at 6 dB above 0.1875, in the block and the floating-point receiver
  alike. The UW peak's parabola is corrected by a table made for the raised cosine, which the pulse
  behind the filter no longer is at large offsets, and a noise-free burst at 0.24 of the symbol rate
  halfway between two samples reads up to 2.3/64 late or early (Verification, TOA spread with the
  carrier ahead of the filter). A correction table per band of the coarse frequency would be the
  next step. The full run also fails because burst 62 (6 dB, +0.219 of the symbol rate) ends
  `rs_fail` where the testbench's reference model expects `ok`, and the floating-point receiver
  fails it too. The short run in `make test` passes.
- The Viterbi scheduler's per-channel queues stay in flops (about 49,000 cells in the large build).
  Their state is 3,072 bits, under the macro threshold, and the cost is the per-channel logic, which
  a RAM would not remove.
- The frame sync unit bench (`make unit-fsync`) passes at seed 11 in both builds, as `make test`
  runs it. Over seeds 1 to 12 it still fails on a few of its own cases (the neither and hold-UW
  kinds, the hold end, a silent channel, and in the large build the residual angle and a missing
  `ok` report), which fail the same way on the revision before the level fix below and have not
  been traced. The UW window level now takes both rails at tau, as the frame sync notes give it.
  With the Q rail at its own instant, data turned by 90 or 270 degrees set the threshold near a
  third of the UW peak, and a search on coded data could confirm a false UW.
- Of the twenty-one blocks laid out alone `sw_esn0`, `sw_rs_bm`, `sw_rs_chien`,
  `sw_vit_acs`, `sw_farrow`, `sw_cordic`, `sw_carrier_loop`, `sw_soft_quantizer`,
  `sw_timing_loop`, `sw_lock_detector`, `sw_fsync_header`, `sw_uw_timing` and
  `sw_report_formatter` pass their checks, the first on ecf3108. `sw_esn0_moments`, which passed
  on ecf3108, misses setup at WC by 23 ps on 415596a (TNS -96 ps), from its `taps_i` port with the
  block constraints' input delay through the equalized Q rail's three-operand sum and saturation.
  That sum now runs over one carry chain, and the block has not been laid out again since. The
  first layout of `sw_acq_fft` (the acquisition's 128-point FFT, 51,939 cells with its line
  macros) routes with 0 DRC violations and setup +60 ps at WC, but misses hold at BC by 17 ps
  (TNS -402 ps) on the write data of a line macro, the macro hold problem of `sw_ingest` and
  `sw_rs_syndrome` below; it had no second attempt. `sw_vit_traceback` and
  `sw_rs_writeback` miss hold at BC by 1 ps on their second attempts, routed with 0 DRC
  violations and setup above +470 ps at WC: their first layouts reached the hold repair's buffer
  limit at the 20 ps margin, and at zero margin routing left one register-to-register path of each
  a picosecond short. `sw_uw_peak` misses setup at WC by 68 ps on its second attempt (-102 ps on the first),
  from its `symbol_history` input port, with the block constraints' input delay, through the
  operand select into the first stage of a product of the UW peak fit, which alone takes about
  720 ps. In the whole block that input is a register of frame sync, and synthesis times the fit
  with +140 ps (large) and +106 ps (small) before placement, so how much is left after a layout of
  frame sync is not known. A layout of `sw_acq_step` alone, at 25 %
  utilization so that its 4,341 port bits fit the die's edge, stopped in clock tree synthesis on
  its third attempt: hold repair reached its buffer limit (4,525 buffers) with -41 ps left at BC
  on the write data of its state RAM macros, with hold repaired to zero, after placement with no
  setup violation. `sw_rs_syndrome` routes with 0 DRC violations and
  setup +106 ps at WC but misses hold at BC by 2 ps on its second attempt, with hold repaired to
  zero because a 20 ps margin ran the repair into its buffer limit on the RAM macro's write data
  inputs, the same kind of macro hold problem as `sw_ingest`, and the whole small build has not been laid out (Synthesis and timing, Layout).
  `sw_ingest`, with the ports' driving cell and load, routes globally with no overflow and no setup
  or hold violation at 25 % utilization and 5 um macro halos, but its detailed routing needs more
  than 19 GB, and it was stopped, so it has no routed check. Its best routed attempt, without port
  drive or load, missed hold at BC by -4 ps. `sw_uw_correlator`, whose sums span two stages, meets
  setup at WC by 232 ps and hold at BC by 19 ps after global routing, but its detailed routing
  (15.5 GB and more than 3 hours) was stopped before the end, so it has no routed check.
