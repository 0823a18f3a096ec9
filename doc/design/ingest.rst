Ingest and context store
========================

The ingest unit (``sw_ingest``) is where every sample enters the block and where each channel's
bookkeeping lives. It counts the samples of each channel, writes them into that channel's
256-sample ring, and keeps a channel table that says what the channel is doing and where its read
cursor stands. Acquisition pulls samples from the rings one at a time, and tracked channels are
issued to the demodulator one symbol at a time together with their loop context. All rings share
one single-port RAM (``sw_ram_sp``, ``NumChannels`` x 256 words of 24 bits), and the context store
is one ``sw_ram_1r1w`` with one word of ``CtxWidth`` bits per channel.

The unit is split into three files: ``sw_ingest`` (input, rings, channel table), ``sw_ingest_issue``
(the issue pipeline and the context store) and ``sw_ingest_arbiter`` (the round-robin arbiter).

Sample input
------------

``s_axis_tready_o`` is ``rst_ni`` itself, so the stream is stalled exactly while the block is in
reset and a sample can be taken in the first cycle after it. A sample whose ``tuser`` is not below
``NumChannels`` is discarded and pulses ``cfg.stray_sample`` one cycle later.

Each channel has a 48-bit sample counter, incremented at the edge that accepts the sample, so
``cfg.sample_count[ch]`` is the number of samples accepted at edges up to and including the
previous one. The sample's number is the counter value before that increment. Its ring address is
``{channel, number[7:0]}``.

The accepted sample is registered for one cycle and then written or dropped, using the channel
table as it stands in that cycle. A channel in idle mode is counted but never written.

Ring port
---------

We give the single RAM port to at most one of three requesters per cycle.

.. list-table::
   :header-rows: 1

   * - Requester
     - Priority
     - Latency
   * - Ring write
     - always first
     - RAM written one cycle after the grant
   * - Acquisition pull
     - alternates with issue reads when both wait
     - ``acq.sample_valid`` three cycles after acceptance
   * - Issue read
     - alternates with pulls when both wait
     - data two cycles after the grant

``acq.pull_ready`` depends only on the write request and on whether an issue read is waiting, not
on ``pull_valid`` or the channel asked for. Acquisition must pull only channels with
``acq.sample_ready`` set. Pulled samples come back in order with their 48-bit number.

Every grant goes through the same registered address stage, so accesses reach the RAM in grant
order. That is why the fill can count a write as soon as it is granted, and why a pull accepted in
the next cycle already sees the sample.

Channel table
-------------

The table is in flops. ``fill`` is the number of written samples at or beyond the cursor. It is
signed because a final step of a burst may move the cursor past the last written sample, and it
then counts back up to zero as those samples arrive.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``mode``
     - 2
     - Idle, search, acquire or track, shown on ``cfg.mode`` and ``acq.mode``
   * - ``cursor``
     - 48
     - Number of the oldest sample still needed
   * - ``fill``
     - 10
     - Written samples from the cursor on, -15 to 256
   * - ``step``
     - 11
     - Cursor advance, fetch offset and samples needed for the next issue
   * - ``result``
     - ``acq_result_t``
     - Acquisition result, sent as ``issue.init``
   * - ``in_flight``
     - 1
     - A symbol is picked and not yet written back
   * - ``first_pending``
     - 1
     - The next issue is the first after acquisition
   * - ``wait_header``, ``wait_descriptor``
     - 1 each
     - Issue only with ``header.ready`` or ``descriptor.free``
   * - ``fresh``, ``rearm_wait``
     - 1 each
     - The channel entered search, and whether detection is held off
   * - ``rearm_known``
     - 1
     - The hold-off lasts to ``rearm_at``, the sample after the failed burst's known last sample
   * - ``rearm_at``
     - 48
     - Not reset, because it is read only with ``rearm_known``
   * - ``overflow``
     - 1
     - A sample was dropped, every further sample is dropped until a flush

``acq.sample_ready[ch]`` is ``fill > 0``. Since the fill drops at the edge that accepts a pull,
acquisition can pull the same channel in consecutive cycles without overrunning it.

Writers of the table
--------------------

Three sources write the mode and the flags. Each acts on channels in a different mode, so two of
them never meet on one channel. Ring writes, pulls and write-backs also move the fill and the
cursor, and these add up within a cycle.

.. list-table::
   :header-rows: 1

   * - Source
     - When
     - Effect
   * - Enable
     - ``cfg.enable[ch]`` and mode idle
     - Mode search, flush, ``fresh`` set, ``rearm_wait`` and ``rearm_known`` cleared
   * - ``acq.update``
     - channel in search or acquire
     - Mode from the update, ``fresh``, ``rearm_wait`` and ``rearm_known`` cleared, flush with
       ``update_flush``. To
       track: stores the result, sets ``first_pending``, step (0, 0, 8), clears both wait flags
   * - Write-back
     - one cycle after ``writeback.valid``
     - Mode from the write-back, or idle with ``flush`` and a pending disable. Cursor and fill move
       by ``step.advance``, or flush. Stores step, wait flags, ``rearm_wait`` and ``rearm_known``, and
       ``rearm_at`` with ``rearm_known``, sets ``fresh`` for search, clears ``in_flight`` and
       ``first_pending``

The context itself is written into the store in the cycle of ``writeback.valid``. The rest of the
write-back is registered first to keep the 48-bit cursor add off the frame sync outputs.

``acq.disable_request[ch]`` is ``!cfg.enable[ch]`` while the channel is not idle.

Flushes and drops
-----------------

A flush sets the cursor to the channel's sample counter as it stands in that cycle, empties the
ring (fill 0) and clears ``overflow``. The sample waiting in the input register was already counted,
so it lands before the flush and is never part of the new ring. For example, if samples 0 to 99 of
channel 3 have been accepted and ``acq.update`` flushes channel 3 in the cycle where sample 100 is
accepted, the cursor becomes 100 and sample 100 is the first one in the ring. A flush by write-back
acts one cycle after ``writeback.valid`` and so includes one more edge of samples.

A sample that finds its channel's fill at 256, or ``overflow`` already set, is dropped. It pulses
``events`` (``EventDropped``) and sets ``overflow``, and every later sample of the channel is dropped
and counted until a flush. A track-mode channel with ``overflow`` or a disable request is then
issued as a flush visit (below). Search and acquire channels are flushed by acquisition.

Issue pipeline
--------------

A channel is a candidate when it is in track mode, not in flight, and either wants a flush visit
(``overflow`` or a disable request) or has ``fill >= step.need``, ``soft_ring.room``, and the header
and descriptor flags it waits for. Candidates are registered, and a pick masks them with the live
``in_flight`` bits so a channel picked in the last cycle is not taken twice.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Pick
     - Round-robin grant, sets ``in_flight``, decides between flush visit and normal issue
   * - Fetch
     - Eight ring reads from ``cursor + fetch_offset``, one per granted cycle. The base count is
       split into an 8-bit add and an increment of the upper 40 bits
   * - Collect
     - Context store read, then the record is registered as ``issue.valid`` for one cycle

The stages overlap, so with the port free of writes an issue leaves every 8 cycles, and about every
9 with a ring write every 9 cycles. From a pick to ``issue.valid`` takes 12 cycles, and a channel can
be picked again 3 cycles after its write-back. With a demodulator and frame sync latency of about
50 cycles, one channel alone runs at about 8.8 Msym/s.

A flush visit skips the fetch, and its samples are left over from the previous issue. Because the
demodulator takes at most one issue per 8 cycles, the collect stage holds back any record that would
leave earlier than 8 cycles after the one before. The last ring read of a normal issue is taken
straight from the RAM output, so its grant waits until the collect stage is empty and the spacing
lets the record leave two cycles later. On the first issue after acquisition ``issue.ctx`` is all
zeros, because the store has not been written for this burst.

Samples beyond ``cursor + need`` are read as they are. On a shortened final step they may be older
samples from the ring, and the demodulator must not use them.

Neighbours
----------

``soft_ring.room``, ``header.ready`` and ``descriptor.free`` are sampled into the candidates a cycle
before the pick. They must reflect a change made by the channel's own symbol (a soft symbol write,
a header take or a descriptor allocation) no later than the cycle after its write-back.

Assertions
----------

``sw_ingest_chk`` is bound to ``sw_ingest`` and checks the following.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - ``a_ready_follows_reset``
     - ``s_axis_tready_o`` equals ``rst_ni``
   * - ``a_no_overwrite``
     - A ring write never lands 256 or more samples ahead of the cursor
   * - ``a_fill_bounded``
     - Fill stays between -15 and 256
   * - ``a_pull_ready_channel``, ``a_pull_mode``
     - A pull is accepted only for a channel with samples, in search or acquire
   * - ``a_sample_latency``, ``a_sample_requested``
     - Every accepted pull returns its sample three cycles later, and nothing else returns
   * - ``a_update_mode``
     - ``acq.update`` only for channels in search or acquire
   * - ``a_one_in_flight``, ``a_writeback_in_flight``
     - One issued symbol per channel, and a write-back only for a channel with one issued
   * - ``a_issue_tracked``, ``a_flight_only_tracked``
     - Only track-mode channels are in flight or issued
   * - ``a_issue_spacing``
     - At least 8 cycles between issues
   * - ``a_last_sample_on_fire``, ``a_flush_issue``
     - The last sample of a normal issue arrives exactly when its record leaves
