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
- Energy detection, a 128-point FFT over the preamble with parabolic interpolation for the coarse
  frequency, cubic Farrow timing recovery with an early-late gate on staggered rails, a CORDIC
  derotator with an OQPSK Costas loop, a data-aided frequency estimate over two blocks of the
  preamble loaded before the UW, lock detector and Es/N0 estimator.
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
```

The tests need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, ccache, and Python 3
with numpy, galois and reedsolo. `.ci/run` installs the Python packages in a virtual environment
and runs lint and elab on both builds, the small build's tests, the coverage report from those
tests, the proofs and the mutants. The tests are built with coverage, so `make coverage` after
`make test` only merges and reports. `full_load` is too long for CI and runs by name only.
`toa_rms` runs 16 bursts per Es/N0 in `make test` and the full 64 with `make top-toa_rms`. The
register header for firmware is `sw/include/sw_bdm_regs.h`.
The firmware calls written against it (`sw/include/sw_bdm_fw.h`, `sw/src/sw_bdm_fw.c`) are plain C99
and are what every top-level test calls, through DPI-C.

## Measured results

| Result | Figure | Measured by |
|---|---|---|
| Unit tests (acquisition, demodulator, frame sync, Viterbi, RS) | pass, small and large builds | `make unit-<unit> BUILD=small SEED=11`, `BUILD=large` |
| Top-level tests, 18 tests from one channel to all channels, and the RS cross-check | pass, small and large builds | `make top BUILD=small SEED=11`, `make top BUILD=large SEED=11` |
| Register map, counters, interrupt, PPS latch, reset in traffic and disables through the C firmware calls (5 of the top-level tests) | pass, small and large builds | `make top BUILD=small SEED=11`, `make top-<test> BUILD=large SEED=11` |
| Full load, every channel at 512 ksym/s in real time | no sample dropped, worst report latency 1,003 cycles, small build | `make top-full_load BUILD=small SEED=11` |
| Report latency | worst 499 cycles in `clean`, every burst checked against 23,000 | `make top-clean BUILD=small SEED=11` |
| Worst-case report latency, every channel ending a burst with I = 8 together at 64 ksym/s | 7,801 cycles against 23,000, large build | `make top-latency_worst BUILD=large SEED=11` |
| Full load in the large build | no sample dropped, worst report latency 1,164 cycles, one Es/N0 estimate out of its limit | `make top-full_load BUILD=large SEED=11` |
| Directed tests for bit identity under load and backpressure, drops, disables, windows and queued bursts, 8 tests | pass, small and large builds | `make top BUILD=small SEED=11`, `make top-<test> BUILD=large SEED=11` |
| TOA RMS error at 10 dB, 64 bursts | 1.394/64 symbol against 1.430/64 (1.5 x MCRB) | `make top-toa_rms BUILD=small SEED=11` (fails, see below) |
| PER 1 % crossing, block against the floating-point receiver on the same bursts | within 0.18 dB at rate 5/6 and 0.28 dB at 7/8, not reached by 5 or 6 dB in the block at rates 1/2 to 3/4 | `make per BUILD=small SEED=11 PER_BURSTS=80 PER_JOBS=2` (fails, see below) |
| Line and branch coverage of the RTL, unit and top-level tests merged | 99.3 % lines, 98.6 % branches, every unit above 90 %, small build, from the data of `make test` | `make coverage BUILD=small SEED=11` |
| Proofs | 6 proofs pass, one bounded at 28 cycles | `make formal` |
| Mutants, 30 deliberate one-line faults | 29 killed, 1 waived | `make mutants` |
| CI on a clean clone, empty `HOME`, `JOBS=2`, `MUTANT_JOBS=2`, machine shared with other builds | pass in 89 minutes, 60 of them `make test` with the full `toa_rms` | `.ci/run` |
| Large build size before placement | 656,805 cells, 148,905 um2, 184 macros | `make synth BUILD=large` (see below) |
| Worst setup slack, slow corner, before placement | +147 ps at 575 MHz | `make synth BUILD=large` (see below) |

The synthesis figures come from one run of the whole large build in which the flow's memory limit
was raised to 4,200 bits on the command line, on a revision whose demodulator record FIFO was 4,130
bits. That FIFO and the control counters have shrunk since, and the plain target has not been rerun
on the final RTL. Layout (`make pnr`) has not been run.

## Known issues

- The carrier loop removes only part of the coarse frequency error (up to 0.28 bin) before it
  holds at D + 928, so in a few bursts the phase enters the UW 30 to 60 degrees off, and after the
  UW the decision-directed loop does not pull it back at 6 to 10 dB. Such a burst decodes a wrong
  header or payload (`hdr_fail` or `rs_fail`). It was seen in about 2 bursts in 450 at 6 dB in a
  demodulator and frame sync harness, and in one of 64 clean 10 dB bursts in `toa_rms`.
- The same fault keeps the block's packet error rate from reaching 1 % at rates 1/2, 2/3 and 3/4.
  From 4 to 6 dB 1 to 6 bursts in 80 end as `hdr_fail` or without a report, where the
  floating-point receiver decodes them, so the 0.5 dB PER target is met only at rates 5/6 and 7/8
  (Verification, section Packet error rate). The offset sweep `sweep` fails on one 10 dB burst
  reported as `hdr_fail` and runs in `make test` as a known issue.
- `toa_rms` fails because of that burst, and its 10 dB TOA spread sits just inside the limit over
  64 bursts (above it over 24). Its short version runs in `make test` as a known issue
  (`dv/tests/known_issues.txt`) and does not decide the target.
- At large frequency offsets (0.1 of the symbol rate) the Es/N0 estimate saturates near 15 dB,
  below the specification's 18 dB for bursts above 20 dB.
- A good burst that follows a `hdr_fail` burst or a carrier drop at minimum guard decodes exactly,
  but its detection point can sit up to 2 samples away from where it is detected after silence,
  and its TOA then differs by 1/64 symbol and its frequency by 1 to 2 Hz. `recover_alone` checks
  the whole report and runs as a known issue.
- After samples are dropped inside a burst, the channel detects again in the rest of that burst
  instead of holding detection off (`drop_holdoff`, a known issue). At seed 11 the next burst is
  still found.
- `make coverage BUILD=large` has not been rerun since `codes` was made to step through every
  interleave depth. Its last run failed only on the depth 5 cover point. `make top-codes
  BUILD=large SEED=11` now reports depths 1 to 8 and passes.
- `make pnr` has not been run. Hold slack is -52 ps with ideal clocks before clock-tree synthesis.
  `sw_viterbi` and `sw_control` do not elaborate as their own top in the small build, because
  their interface ports take the large build's default channel count.
- The large build is big. The acquisition FFT input buffer uses 32 register-file macros at 28 of
  64 bits, and the RS payload slots 64 macros.
- A channel disabled while it waits for a header result stays in track until that result is back,
  and its ring can drop samples meanwhile, which are counted.
