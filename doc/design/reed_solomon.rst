Reed-Solomon decoder
====================

The RS decoder (``sw_rs_decoder``) is shared by all channels. It takes the Viterbi decoder's
bytes on ``decoded`` (``sw_byte_if``), builds each codeword's syndromes while the bytes arrive,
and stores the data bytes in the channel's payload slot. When a burst's last byte is in, its
codewords are decoded one after another and corrections are written back into the slot. The
report then goes to the formatter on ``report`` (``sw_report_if``), which reads the slot words and
releases the slot.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``sw_rs_pkg``
     - GF(256) functions, sizes and the records passed between stages
   * - ``sw_rs_syndrome``
     - Input buffer, per-channel counters, syndrome RAM, slot writes, slot ownership
   * - ``sw_rs_fetch``
     - Reads a finished burst's syndromes, one codeword at a time
   * - ``sw_rs_bm`` and ``sw_rs_bm_cell``
     - Berlekamp-Massey on two interleaved codewords
   * - ``sw_rs_chien``
     - Chien search and Forney, 8 positions per cycle, and the decision
   * - ``sw_rs_writeback``
     - Correction read-modify-writes and the per-burst outcome
   * - ``sw_rs_decoder``
     - Queues, slot RAM arbitration and report ordering

Input and syndromes
-------------------

Byte *j* of a burst belongs to codeword *j* mod I at position *j* div I. We keep a codeword
index and a position per channel and step them like an odometer, so no divider is needed. The
header fields are taken from the first byte, and ``last`` marks the final byte.

Every byte updates its codeword's 2t syndromes with one Horner step,
S\ :sub:`i` = S\ :sub:`i` alpha\ :sup:`i` + r. The syndromes and an 8-byte staging word share
one row of the syndrome RAM per codeword (``sw_ram_1r1w``, ``NumChannels`` x ``MaxDepth`` rows of
320 bits). The update is a read-modify-write over three cycles. A row that is still on its way to
the RAM is forwarded from the two write stages, so back-to-back bytes of one codeword (I = 1) are
handled at full rate. Position 0 starts from zero syndromes, so a row never needs clearing.

Data bytes are placed in the staging word at byte ``position[2:0]``. On ``position[2:0]`` = 7, or on
the last data byte, the word is written to the slot at ``{channel, codeword, position[7:3]}``.
Parity bytes only update the syndromes. The slot RAM is one ``sw_ram_1r1w`` of
``NumChannels`` x ``MaxDepth`` x 32 words of 64 bits.

Multiplying by a constant power of alpha is a fixed XOR network of three levels. We therefore
treat it as logic, not as a multiply, and keep the Horner step and the Chien stepping in one cycle.
Every product of two variables (Berlekamp-Massey and Forney) spans two registered stages.

Decoding
--------

A finished burst is queued. ``sw_rs_fetch`` reads each codeword's syndromes in turn and scales
them by alpha\ :sup:`i d`, where d = (-k') mod 8. This is the syndrome of the codeword followed by
d zero bytes, so its length k' + 2t + d is a multiple of 8 and every Chien group of 8 positions
covers exactly one slot word. The fetch has priority over the input stage on the syndrome RAM read
port.

Berlekamp-Massey uses the reformulated inversionless form, where each iteration is one level of
multiplies on 3t + 1 cells. The two-stage multiply leaves the cell registers free every other
cycle, so a second codeword runs in them. Each codeword completes 2t iterations in 4t cycles and
leaves after one more iteration slot, which gives 33 cycles per codeword at t = 16 with both
codewords running. For t = 8 the constant 1 is loaded at cell 24 instead of 48 and only 16
iterations run. The result is the locator Lambda (t + 1 terms), the evaluator Omega (t terms) and
the locator length L = t - k/2, where k is the algorithm's step counter.

The Chien search steps from degree 0 upwards, that is from the last slot word of the codeword to
the first, 8 positions per cycle, and visits only the ceil((k' + 2t) / 8) words of the shortened
codeword. The d padding positions of the first group are masked. Forney needs an extra factor
X\ :sup:`-2t` with this form of Omega, so the error value is
e = X\ :sup:`-2t` Omega(X\ :sup:`-1`) / Lambda\ :sub:`odd`\ (X\ :sup:`-1`). The factor is folded
into the stepping constants of the Omega terms and into a per-lane constant. The inverse comes from
a 256-entry table, and the product takes two stages. Each group with a root in a data byte writes
one fix entry (word index and 64-bit error pattern) into one half of a double buffer.

A codeword is corrected only if k >= 0, the degree of Lambda equals L, and the number of roots
found at positions inside the shortened codeword equals L. A root outside the scanned positions is
never counted, so such a codeword fails. Otherwise the fix entries are dropped, the bytes stay as
received, and the codeword's entry is 0xFF.

The write-back applies a codeword's fix entries while the Chien search scans the next one. Each
entry reads its slot word, XORs the pattern and writes the word back two cycles after the read.
Codewords of a burst are decoded in order, so one accumulator collects the corrected counts. A
corrected count is the number of corrected bytes in the codeword, parity bytes included. The
pipeline sustains one codeword per 33 cycles at t = 16 with k' = 223. For t = 8 the Chien search
sets the pace at one cycle per slot word of the codeword.

Slot RAM access
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Users
     - Rule
   * - Read
     - correction reads, formatter reads
     - A correction read wins and holds ``report.read_ready`` low for that cycle
   * - Write
     - input slot writes, correction writes
     - Both write two cycles after issue. A word-ending byte is not issued in a cycle in which a
       correction reads, so the two never meet

Formatter reads are answered in request order, with ``report.data_valid`` exactly two cycles after
the accepted request. With no correction pending, one word is read every cycle.

Memories
--------

.. list-table::
   :header-rows: 1

   * - RAM
     - Large build
     - Small build
     - ASAP7 macros, large and small
   * - Slot RAM
     - 8192 x 64
     - 1024 x 64
     - 64 and 8 ``fakeregfile_128x64``
   * - Syndrome RAM
     - 256 x 320
     - 32 x 320
     - 10 ``fakeregfile_128x64``, 7 ``fakeregfile_32x46``
   * - Fix buffer
     - 32 x 69
     - 32 x 69
     - 2 ``fakeregfile_32x46``

We keep both large RAMs one-read-one-write. A single-port bank per channel would suit the slot RAM,
because a channel's slot is written, corrected and read out in separate phases, but the correction
read-modify-write would then meet its own write in the bank and run at half rate. The single-port
macros are also larger here: 32 ``fakeram_256x64`` take about 22,000 um\ :sup:`2` against
17,600 um\ :sup:`2` for the 64 register files. The syndrome RAM is read and written in every cycle
of a run of bytes, so a single-port version would halve the input rate for a saving of about
140 um\ :sup:`2`, and only in the small build.

The fix buffer holds only 2,208 bits, under the size at which the wrapper picks a macro, but in
flops its write decode and read mux came to about 12,000 cells in ``make synth BUILD=large``. It
is therefore set to map to register files with ``AlwaysMacro``.

Reports and slots
-----------------

Every burst end (a last byte or a marker beat) enters one order queue as it leaves the input
stage, and reports leave in that order. A marker therefore waits behind every burst that ended
before it, including an earlier burst of its own channel that is still decoding. A burst report
carries ``ok`` or ``rs_fail`` and the corrected counts, with 0 for codewords at and beyond I. A
marker report carries the marker's status and slot and all counts 0.

A marker beat that arrives while its channel is receiving a burst aborts it. The partial state is
dropped, the slot is freed without a release, and the report is ``truncated``.

.. list-table::
   :header-rows: 1

   * - Event
     - ``decoded.slot_free[ch]``
   * - First byte of a burst accepted
     - 0 from the next cycle
   * - ``report.release_valid`` for ``ch``
     - 1 from the next cycle
   * - Abort marker accepted
     - 1 once the marker reaches the head of the input buffer, normally within three cycles

The queues are sized for at most two bursts per channel between the input and the report, which the
descriptor store guarantees. The input stage stalls rather than overflow them. While ``rst_ni`` is
low, ``decoded.ready``, ``report.valid`` and ``report.read_ready`` are low.

Verification
------------

The unit testbench (``dv/unit/rs``) runs ``gen.py``, which builds random bursts with reedsolo, checks
every codeword and every decoding outcome against galois, and writes the stimulus and the expected
reports and payloads. Bursts use I from 1 to ``MaxDepth``, k' over its whole range, t = 8 and 16,
and 0 to t, t + 1 and more byte errors per codeword. Markers and aborted bursts are mixed in.
Channels interleave byte by byte, and ready, read requests and releases are random. The traffic is
cut by a reset and restarted in the first cycle after it. A last phase sends a full-length t = 16
burst on every channel at once and checks that decoding after the last byte stays within 40 cycles
per codeword plus 200. The checkers in ``rtl/chk/sw_rs_*_chk.sv`` assert the handshakes, the slot
ownership, one report per burst and the rule that a codeword is reported as corrected only within
t.

.. list-table::
   :header-rows: 1

   * - Run
     - Reports checked
     - Codewords (undecodable)
     - Bytes corrected
     - Throughput phase
   * - ``make unit-rs BUILD=small SEED=11``
     - 93
     - 177 (29)
     - 730
     - 32 codewords in 1,171 cycles after the last byte
   * - ``make unit-rs BUILD=large SEED=11``
     - 114
     - 528 (98)
     - 2,079
     - 256 codewords in 8,761 cycles after the last byte

Seeds 1 to 24 of the small build and 1 to 8 of the large build pass as well. A user cover build
reaches every cover point of the checkers, among them a byte held back by a correction read,
forwarding from both write stages and an aborted burst. The unit also runs in every top-level
test of the full design.
