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
  derotator with a decision-directed OQPSK Costas loop, lock detector and Es/N0 estimator.
- Unique-word correlation at four timing phases and all four carrier rotations, time of arrival to
  1/64 symbol, header with CRC-8.
- K=7 Viterbi decoder with depuncturing for rates 1/2 to 7/8, Reed-Solomon (255,223) and
  (255,239) shortened, bytewise interleave depth up to 8.
- One report per burst on a 64-bit AXI4-Stream, followed by its bytes, under any output
  backpressure. AXI4-Lite registers with scheduled and free-running windows and a PPS latch.

The specification is in `doc/`: `burst_format.rst` (the burst and its codes) and `interface.rst`
(ports, registers, reports, reset). `doc/design/` describes each unit and
`doc/design_review.rst` the review of the plan.

## Running

```
make test BUILD=small SEED=11     # unit and top-level tests
make lint BUILD=small             # Verilator -Wall and slang
make elab BUILD=small             # Yosys structural check
```

The tests need Verilator 5.052, slang, Yosys with `read_slang`, and Python 3 with numpy, galois and
reedsolo. `.ci/run` installs the Python packages in a virtual environment and runs lint, elab and
test.
