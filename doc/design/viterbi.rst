Viterbi decoder
===============

The Viterbi decoder (``sw_viterbi``) is shared by all channels. Frame sync appends each
channel's soft symbols to that channel's soft ring and posts the work: a header to decode, a
payload burst that starts with the next symbol, a burst without payload, or the truncation of the
burst being written. The decoder cuts every burst into jobs of 32 trellis steps and runs the jobs
of all channels on one add-compare-select (ACS) engine. A separate traceback engine works on the
previous job while the ACS engine runs the next one, and the decoded bits leave on ``decoded``
(``sw_byte_if``) as bytes, most significant bit first.

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``soft_ring``
     - ``sw_soft_if.ring``
     - Soft symbols in, ``room`` per channel out
   * - ``post``
     - ``sw_post_if.sink``
     - Work posted by frame sync, always accepted
   * - ``header``
     - ``sw_header_if.decoder``
     - Header results, held until frame sync takes them
   * - ``decoded``
     - ``sw_byte_if.source``
     - Bytes and markers to the RS decoder, ``slot_free`` in

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``sw_vit_pkg``
     - Widths, job records, puncture tables, branch labels, modulo metric order
   * - ``sw_vit_scheduler``
     - Write pointers, ring room, the two-entry burst queue and header job of each channel, job
       choice
   * - ``sw_vit_soft_ring``
     - Soft rings, eight symbols per RAM word
   * - ``sw_vit_acs``
     - Depuncturing, branch metrics, 16 ACS lanes, metric banks and context, best state
   * - ``sw_vit_survivor``
     - Survivor rings and the header survivor buffer
   * - ``sw_vit_traceback``
     - Traceback and release of decoded bits
   * - ``sw_vit_output``
     - Byte and marker beats
   * - ``sw_vit_arbiter``
     - Round-robin pick, used for header jobs, payload jobs and markers

Jobs
----

A channel keeps a queue of two posted bursts and at most one header job. Header jobs go first.
Among channels whose head burst can run a payload job we pick round-robin. A payload job is
eligible when its channel has no job or traceback in flight, the burst has started or
``decoded.slot_free`` is set for the channel, and either the burst is completely written or
enough symbols are in the ring for 32 steps from any puncture phase with an odd coded bit pending:

.. list-table::
   :header-rows: 1

   * - Rate
     - 1/2
     - 2/3
     - 3/4
     - 5/6
     - 7/8
   * - Symbols needed
     - 33
     - 25
     - 22
     - 20
     - 19

The chosen job passes a grant, a context fetch and a shaping stage before the engine takes it,
so the next job is normally waiting when the engine finishes. The shaping stage also computes the
burst length of N = 8 I (k' + 2t) + 6 steps once per burst, with the product split over the fetch
and shaping stages. Bursts have at least 142 steps, so the first job of a burst is always a full
32-step job and we can compute N while it runs.

The engine restores the channel's 64 path metrics from the metric context in four cycles (a
burst's first job and every header job start instead with state 0 at 0 and the other states at
256), then runs one step every four cycles. In cycle k of a step, lane l computes successor state
16k + l from predecessors 8k + l/2 and 32 + 8k + l/2, so the metrics of a step are read from one
bank and written to the other. The state holds the last six input bits with the newest in bit 0.
Metrics are 10 bits wide and compared modulo 2\ :sup:`10`, which is safe because the spread stays
below 256 + 6 x 28. The metrics of the last step of a job are saved to the context and searched
for the best state, two compare levels per cycle.

Branch metrics are prepared one step ahead. Each coded bit costs 7 - s against a sent 0 and 7 + s
against a sent 1 for the 4-bit soft value s (-8 is read as -7). A punctured bit costs 0 either
way. The depuncturer holds the current and the next soft symbol and steps through the puncture
table of the burst format specification (section Convolutional code). The symbol pointer, the
half-symbol flag and the puncture phase are stored back at the end of the job, so a coded bit left
over in the middle of a symbol is simply read again by the next job.

A job costs 138 cycles: 128 for the steps, 5 to restore metrics and load the first symbols, and
5 to finish the best-state search and hand over. That is 133 Msteps/s with jobs waiting. A lone
channel alternates its own job and traceback and gets about 68 Msteps/s.

Traceback
---------

Decisions are written as one 64-bit word per step to the channel's survivor ring of 128 steps
(one ``sw_ram_1r1w`` of 128 x 64 per channel). Header jobs write to one of two 64-step regions of
a separate header buffer, so they never touch a channel's metrics or survivors.

The traceback engine reads one word per cycle, newest step first, and shifts the decoded bit
(bit 0 of the state) into a release register. After job j of a burst (counting from 0, j >= 3) it
starts at the best state, walks back 128 steps and keeps the last 32 bits, which are steps
32 (j - 3) to 32 (j - 3) + 31. After the final job it starts at state 0, walks back to the first
step not yet released and drops the 6 tail bits, so it releases up to 120 bits. A header
traceback walks 46 steps from state 0 and returns 40 bits with the first decoded bit in bit 39.

A channel is not eligible again until its own traceback has finished, so a new job never
overwrites survivors that are still being read. The ACS writes and traceback reads of one ring
use the two ports of a one-read-one-write RAM. A header region is taken when the header job is
chosen and freed when its traceback ends.

Soft rings and room
-------------------

Each channel has a 256-symbol ring. The symbols of the word being filled are gathered in flops and
written to the RAM (``NumChannels`` x 32 words of 64 bits) with the eighth symbol. A read of a
symbol still in the gathered word is taken from the flops.

``soft_ring.room[ch]`` is set while fewer than 256 symbols are held. A symbol is held from its
write until the job that reads it has ended. In ring order the candidates for the oldest held
symbol are the head burst's read pointer, the start of the second burst and the start of a
pending header. Symbols of an aborted burst, of a finished burst and symbols that no post has
claimed (a header cut short) are not held.

Output
------

A release goes to a one-entry output buffer and leaves one byte per beat with the channel, slot
and header of the channel's head burst. ``first`` is set on the first byte of a burst and
``last`` on its final byte. A burst without payload gives one beat with ``marker``, its status,
and ``first`` and ``last`` set. An aborted burst stops taking jobs, lets its job in flight finish
and then gives a marker beat with status ``truncated``, after the bytes already released. That
marker has ``first`` set only when no byte of the burst was sent. The head burst leaves the queue
when its last beat is taken.

Output backpressure holds the output buffer, then the traceback engine, then the ACS engine at
the end of its job. Header jobs wait behind it too, so the header wait is bounded only while the
output moves. With all 32 channels posting a header at once it is about 32 x 190 cycles plus one
payload job.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Store
     - Words x bits
     - Large build, bits
   * - Soft rings
     - ``NumChannels`` x 32 x 64
     - 65,536
   * - Metric context
     - ``NumChannels`` x 4 x 160
     - 20,480
   * - Survivor rings
     - ``NumChannels`` rings of 128 x 64
     - 262,144
   * - Header survivors
     - 128 x 64
     - 8,192

The metric banks (2 x 64 x 10 bits), the gathered soft words and the per-channel queues are flops.

The per-channel queues stay in flops because a context RAM would not make them smaller. The fields
that are read for one channel at a time (the header fields other than the rate, the status and
slot of both entries, and the step counts and puncture phase of the head burst) come to 96 bits per
channel, or 3,072 bits with 32 channels. That is below the 4,096 bits at which the RAM wrappers
switch to a macro, so the RAM would still be built from flops, and it would add a cycle to the
output's lookup. The rest of a channel's state feeds the room and request logic of every channel
in every cycle. We tried two cheaper changes with ``make synth BUILD=large
SYN_TOP=sw_viterbi`` and kept neither:

.. list-table::
   :header-rows: 1

   * - Scheduler variant
     - ``u_scheduler`` cells
     - Worst slack (ps)
   * - Two-entry queue that shifts on dequeue (kept)
     - 49,382
     - 287
   * - Write pointer, countdown and step count updates computed once for the channel concerned
     - 50,335
     - 277
   * - Burst words that never shift, with a head flop per channel
     - 49,269
     - 278

Verification
------------

The unit testbench ``tb_vit`` drives the soft ring, post and header interfaces as frame sync
would. ``gen.py`` draws the bursts with random headers (valid CRC), k', I and payload bytes,
encodes and punctures them with its own encoder written from the burst format specification, and
writes the soft symbols and the expected bytes. The first burst of every channel is rate 1/2 and
noise-free, and later bursts rotate through all five rates. Some 60 % of the later payload bursts
are noisy (Eb/N0 from 6 dB at rate 1/2 to 8.6 dB at 7/8), and a noise draw is kept only if a plain
full-length soft Viterbi in the script decodes it. The mix also has ``hdr_fail`` markers, bursts
cut inside the header or right after it, and payload bursts aborted at a random symbol. The
testbench writes one symbol per cycle at most, interleaves the channels, toggles ``slot_free``
like the RS decoder, varies ``decoded.ready`` between always, 50 %, 5 % and held low, and resets
the unit in mid-traffic before the checked run, which starts in the first cycle after reset.
Every byte, marker, flag, slot and header field and every header
result is compared with the reference. The bound checker ``sw_vit_chk`` checks the output
handshake, ring overflow, header results held until taken, and that a channel's job and traceback
never overlap. It also checks that a channel posts a header only once its previous header job,
traceback included, has finished and the result was taken, so every header post gives exactly one
result.

.. list-table::
   :header-rows: 1

   * - Run
     - Bursts
     - Steps in whole payload bursts
     - Raw bit errors corrected
     - Engine rate with work waiting
     - Longest header wait, output free
   * - ``make unit-vit BUILD=small SEED=11``
     - 48
     - 40,052
     - 94
     - 132.7 Msteps/s
     - 1,896 cycles
   * - ``make unit-vit BUILD=large SEED=11``
     - 96
     - 60,804
     - 272
     - 132.1 Msteps/s
     - 2,492 cycles

Seeds 1 to 12 and 21 to 26 of the small build and 1 to 4 and 21 to 23 of the large build also
pass. The unit also runs in every top-level test. Synthesized alone with the large-build parameters
(85,161 cells and 44 macros), it meets 575 MHz at the slow corner with 191 ps of setup slack
before placement.
