Control and output
==================

The control unit (``sw_control``) holds the register map, the per-channel configuration and
windows, the PPS latch, the counters and the interrupt, and it turns finished bursts into the
report stream. It is built from the blocks below, all on ``clk_i`` with the synchronous reset.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``sw_axil_regs``
     - AXI4-Lite slave, address decode, ``ID``, ``BUILD``, ``IRQ_STATUS``, ``IRQ_ENABLE``, ``irq_o``
   * - ``sw_channel_regs``
     - ``CH_CFG``, ``CH_SYM_RATE``, ``CH_THRESHOLD``, ``CH_STATUS``
   * - ``sw_window_regs``
     - Window staging registers, active and next window sets in a ``sw_ram_1r1w``
   * - ``sw_pps``
     - PPS synchronizer and latches, ``PPS_COUNT``, sample count reads, the shadow register
   * - ``sw_counters``
     - Channel counters and ``STRAY_COUNT``
   * - ``sw_descriptor_store``
     - Two descriptor slots per channel in a ``sw_ram_1r1w``
   * - ``sw_report_queue``
     - Finished bursts from the RS decoder, eight entries
   * - ``sw_report_formatter``
     - Report beats, payload reads and byte packing, output stream

Register access
---------------

The AXI4-Lite slave decodes an address into a global or channel register index as soon as the
address is accepted, and drives a small register bus that every block listens to. Unmapped
addresses never reach the bus, so they answer SLVERR and change nothing. An address that is not a
multiple of four is unmapped too, and ``WSTRB`` is not looked at. AW and W are held in separate
one-entry registers, so they can arrive in any order and with any gap. A write commits when both
are held and no response is waiting. One access of each kind is handled at a time, which is plenty
for firmware.

``RVALID`` rises three cycles after the read address is accepted. The decoded address is
registered when it is accepted, and every block samples its registers in the next cycle. Most
blocks then register their own word (zero when the register is not theirs), which the slave ORs
together. The counter block needs one more cycle for its RAM and adder, and the slave adds its word
last. Because all blocks sample in the cycle right after the read was accepted, and a write accepted
in the same cycle commits no earlier than that, a read and a write accepted together on one address
return the old value. The same rule makes a counter read in the cycle of its increment return the
old count.

A write to ``CH_WIN_CMD`` is answered only after the window sets have changed, three cycles after
the commit. Until then no other write commits.

Every ready and valid output is ANDed with ``rst_ni``, so it is low during reset and the readies
are high in the first cycle after it.

Channel configuration
---------------------

``CH_CFG.ENABLE`` drives ``cfg.enable``. A write of 1 sets it only while ``cfg.mode`` reads idle
(or leaves it set), and a write of 0 clears it at once. The datapath treats a clear enable on a
channel that is not idle as the disable request, which ``CH_STATUS.DISABLE_PENDING`` shows. The
other configuration fields go to the datapath as written and are sampled there at detection.

Windows
-------

Each channel has staging registers (``CH_WIN_OPEN_LO``, ``CH_WIN_OPEN_HI``, ``CH_WIN_LEN``) and two
window sets. A command write passes a three-stage pipeline. The first stage copies the channel's
staging registers, the second adds the low 32 bits of ``open_at`` and ``4 len_sym`` and keeps the
carry, and the third adds the upper 16 bits. The sets are then updated in a single step in this
order: a retirement from the datapath (``cfg.window_pop``) in the same cycle moves the next set
into the active one, then ``CANCEL`` empties both sets, then ``ARM`` fills the active set if it is
empty, else the next set. If both are still full, the ARM is refused with SLVERR and nothing
changes. Writing ``ARM`` and ``CANCEL`` together therefore replaces everything queued by the staged
window.

For example, ``open_at`` = 0x0001_FFFF_FFF0 and ``len_sym`` = 0x10 give ``close_at`` =
0x0002_0000_0030, with the carry taken from the low half.

The counts of both sets sit in a window RAM (``sw_ram_1r1w``) with two words per channel, each word
holding ``free_run``, ``open_at`` and ``close_at``. A flop per channel says which of the two words is
the active set, and the valid bits of both words are flops as well. ``ARM`` writes the staged window
into the word it fills, and a retirement only flips the channel's flop, so no count is ever copied
from one set to the other. With 32 channels the RAM is 64 words of 97 bits and maps to two
``fakeregfile_64x64`` macros, while the small build keeps it in flops.

Acquisition sees the windows through two signals. ``cfg.window_valid`` holds the active valid bit of
every channel in every cycle. For the counts, acquisition drives ``cfg.window_read_channel`` with
the channel of the step entering its pipeline, and ``cfg.window_view`` returns that channel's active
set in the next cycle, when the step reaches the second stage of the acquisition pipeline. The view
shows the sets as they stand after the request cycle, so a command or a retirement in that cycle is
seen by the step. When a command writes the very word being read, we take the view from the last
stage of the command pipeline and leave the RAM idle, because the macros do not define a read and
a write of one word in the same cycle. That stage holds its command until the next one, which
applies at least four cycles later. We read the RAM only when the active set is valid, and the view
shows zero counts otherwise, so no word is read before an ``ARM`` has written it and the RAM needs
no clear after reset.

A step keeps its view until its decision seven cycles later, and a command can change the active
set in that time. For example, the active window W1 closes at n + 1 and the step for sample n reads
it. A few cycles later ``ARM`` with ``CANCEL`` writes W2 into the same word. The step still holds
W1, finds its close reached and retires the active set, which is now W2, so W2 would never catch
its burst. To avoid this, each channel has a 2-bit window tag that counts the commands that write
the active word or cancel a live active set. The view carries the tag (``cfg.window_view_tag``),
the step returns it with its retirement (``cfg.window_pop_tag``), and a retirement whose tag no
longer matches is dropped. A dropped retirement counts no discard and raises no interrupt. Commands
apply at least four cycles apart, so at most two changes fall inside one step and the tag cannot
wrap before the step returns. Acquisition also holds back a retirement when the channel's active
set is no longer valid in the cycle it is sent, which happens after a ``CANCEL`` in the last two
cycles of the step.

The staging registers (81 bits per channel) and the channel configuration (64 bits per channel)
stay in flops. With 32 channels they hold 2,592 and 2,048 bits, below the 4,096 bits at which the
RAM wrappers switch to a macro, so a RAM would still be built from flops. Both are also read from
two sides (register reads and the command pipeline, or register reads and acquisition), which one
read port could not serve without stalling one of them.

PPS latch
---------

``pps_i`` passes ``sw_sync`` (two stages) and a rising-edge detector. With E the first edge at
which the first stage samples ``pps_i`` high, the second stage is high after E + 1 and the edge
pulse is high in the cycle after E + 1. Every channel's latch copies ``cfg.sample_count`` at the
end of that cycle. ``cfg.sample_count`` counts the samples accepted up to and including the
previous edge, so the latch holds the count up to and including E + 1. ``PPS_COUNT`` and
``IRQ_STATUS.PPS`` change at the same edge. The synchronizer and the edge detector reset to zero,
so a ``pps_i`` that is high when reset ends counts as an edge.

A read of any ``_LO`` register stores bits 47:32 of the same 48-bit value in the one shadow
register, which every ``_HI`` register returns.

Counters and interrupt
----------------------

Events from ingest, acquisition and frame sync are registered first and counted in the next
cycle. Every unit may report one event per cycle and all of them may land on the same counter, so
a counter adds up to three in one cycle.

The 32-bit counts sit in a ``sw_ram_1r1w`` with one word of nine counters per channel (32 x 288
bits in the large build, seven ``fakeregfile_32x46``). Events go to a small pending count per
counter in flops instead, 8 bits wide in the large build and 6 in the small. A scanner visits one
channel per cycle: it reads the channel's RAM word and takes its pending counts, which restart from
the events of that cycle, and two cycles later it writes the word back with the counts added. A
counter read takes the RAM read port from the scanner for one cycle and returns the RAM word plus
the pending count plus any amount still in the scanner's two stages. The result is the same count a
plain flop counter would hold in that cycle. Reads are at least four cycles apart, so each channel
is visited at least once every 2 ``NumChannels`` cycles and a pending count stays below 3 x 2
``NumChannels``, which its width covers. A RAM word counts as zero until the scanner has first
written it after reset, so the RAM needs no clearing.

``CH_WIN_DISCARD`` counts accepted window retirements with ``cfg.window_pop_discarded`` set. The
acquisition unit also reports these as ``EventWindowDiscard``, and we ignore that event to avoid
counting the same discard twice. The report counters count the status of each report when its last beat leaves.

.. list-table::
   :header-rows: 1

   * - ``IRQ_STATUS`` bit
     - Set by
   * - ``REPORT``
     - the last beat of a report accepted on the stream
   * - ``WINDOW``
     - an accepted ``cfg.window_pop`` with ``cfg.window_pop_discarded``
   * - ``DROP``
     - an ``EventDropped`` event
   * - ``PPS``
     - the PPS edge pulse

A set wins over a write-one-to-clear of the same bit in the same cycle. ``irq_o`` is registered
from ``IRQ_STATUS & IRQ_ENABLE``, so it follows a status change by one cycle.

Descriptors
-----------

Frame sync allocates the slot named by ``next_slot`` and later writes the descriptor to it.
``free`` is high while a channel has fewer than two slots in use. The slot given in the RS
decoder's report is released when that report's last beat leaves the stream. The descriptors sit in
one ``sw_ram_1r1w`` of 2 ``NumChannels`` words of ``descriptor_t``, which is above the flop limit
in the large build.

Report formatter
----------------

The report queue holds eight finished bursts. A report with payload takes the decoder longer to
finish than the formatter needs to send it, so the queue rarely holds more than a few, and when it
is full the decoder simply waits. The formatter takes one entry at a time from the report queue. It
reads the descriptor (one cycle), computes I k' from the header in two registered stages, and sends
the four report beats. A report with status ``truncated`` whose descriptor has ``header_ok`` clear
shows all header fields as 0. For ``ok`` and ``rs_fail`` the payload follows. For the other
outcomes beat 3 is zero and ``tlast`` is on beat 3.

Payload words are requested from the RS decoder in slot order (word ``{codeword, position[7:3]}``)
while the report beats go out. Read data has no backpressure, so every request takes one of four
credits, which comes back when the word leaves the data queue. Every word carries eight bytes
except the last word of a codeword, which carries ((k' - 1) mod 8) + 1. The packer keeps up to
seven bytes waiting, shifts the next word's valid bytes in behind them and sends a beat whenever
eight are ready. A beat can therefore hold the end of one codeword and the start of the next. After
the last word, any waiting bytes go out as the last beat with ``tkeep`` covering them and zero in
the unused lanes. ``report.release_valid`` pulses once the last word has been taken.

For example, with I = 2 and k' = 5 each codeword is one word with five valid bytes. The first word
leaves five bytes waiting, the second adds five more, so one full beat is sent (codeword 0 bytes 0
to 4, codeword 1 bytes 0 to 2) and a last beat with ``tkeep`` = 0x03 follows.

Beats pass a two-entry output queue, which keeps ``m_axis_tready_i`` out of the formatter's logic.
The entry carries the channel, slot and status, so the counters, the ``REPORT`` interrupt and the
slot release act when the last beat is accepted. Without a beat, ``tkeep``, ``tlast`` and ``tuser``
read zero, so they are known straight after reset.

Checkers
--------

Bound checkers cover the AXI4-Lite and AXI4-Stream rules (including quiet outputs in reset and
readiness right after it), the report queue bound, slot allocation (never a slot in use, release in
allocation order, writes only to allocated slots), payload reads within the credits, one release
per payload report, window retirement of a live window only, window commands at least four cycles
apart, no window RAM read of a word in the cycle it is written, and pending counter counts that
never wrap.
