// Per-channel event and report counters and the stray sample count. The 32-bit counts live in one
// RAM word per channel, and events go to small pending counts in flops, so any number of events
// per cycle is taken without loss. A scanner folds one channel's pending counts into its RAM word
// per cycle, and a register read adds the RAM word, the pending count and any fold in flight.

module sw_counters #(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Events, at most one per source and cycle
    input logic                                   ingest_valid_i,
    input logic           [ChannelIndexWidth-1:0] ingest_channel_i,
    input sw_pkg::event_e                         ingest_kind_i,
    input logic                                   acq_valid_i,
    input logic           [ChannelIndexWidth-1:0] acq_channel_i,
    input sw_pkg::event_e                         acq_kind_i,
    input logic                                   fsync_valid_i,
    input logic           [ChannelIndexWidth-1:0] fsync_channel_i,
    input sw_pkg::event_e                         fsync_kind_i,
    input logic                                   discard_valid_i,
    input logic           [ChannelIndexWidth-1:0] discard_channel_i,
    input logic                                   stray_i,

    // Report that has left
    input logic                                    report_valid_i,
    input logic            [ChannelIndexWidth-1:0] report_channel_i,
    input sw_pkg::status_e                         report_status_i,

    // Register bus, read data two cycles after read_i
    input  logic                                  read_i,
    input  logic                                  read_global_i,
    input  logic [         ChannelIndexWidth-1:0] read_channel_i,
    input  logic [sw_ctrl_pkg::RegIndexWidth-1:0] read_index_i,
    output logic [    sw_ctrl_pkg::DataWidth-1:0] read_data_o,

    output logic drop_o
);

  import sw_pkg::*;
  import sw_ctrl_pkg::*;

  localparam int unsigned NumSources = 3;
  localparam int unsigned CounterIndexWidth = $clog2(NumCounters);
  localparam int unsigned WordWidth = NumCounters * CounterWidth;

  // A counter read takes the RAM port from the scanner for one cycle, and reads are at least four
  // cycles apart, so a channel is folded at least every 2 NumChannels cycles. Each counter takes
  // up to three events per cycle in between.
  localparam int unsigned MaxHits = NumSources;
  localparam int unsigned PendingWidth = $clog2(2 * MaxHits * NumChannels + 1);
  localparam int unsigned ExtraWidth = PendingWidth + 2;

  typedef logic [NumCounters-1:0][PendingWidth-1:0] pending_word_t;
  typedef logic [NumChannels-1:0][NumCounters-1:0][PendingWidth-1:0] pending_t;
  typedef logic [NumCounters-1:0][CounterWidth-1:0] count_word_t;

  // The fold pipeline needs two cycles between visits of one channel
  if (NumChannels < 4) begin : g_channel_check
    $error("sw_counters needs at least 4 channels");
  end

  // Event registers
  logic [NumSources-1:0] event_valid;
  logic [ChannelIndexWidth-1:0] event_channel[NumSources];
  event_e event_kind[NumSources];
  logic discard_valid;
  logic [ChannelIndexWidth-1:0] discard_channel;
  logic stray;
  logic report_valid;
  logic [ChannelIndexWidth-1:0] report_channel;
  status_e report_status;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      event_valid   <= '0;
      discard_valid <= 1'b0;
      stray         <= 1'b0;
      report_valid  <= 1'b0;
    end else begin
      event_valid   <= {fsync_valid_i, acq_valid_i, ingest_valid_i};
      discard_valid <= discard_valid_i;
      stray         <= stray_i;
      report_valid  <= report_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    event_channel[0] <= ingest_channel_i;
    event_kind[0]    <= ingest_kind_i;
    event_channel[1] <= acq_channel_i;
    event_kind[1]    <= acq_kind_i;
    event_channel[2] <= fsync_channel_i;
    event_kind[2]    <= fsync_kind_i;
    discard_channel  <= discard_channel_i;
    report_channel   <= report_channel_i;
    report_status    <= report_status_i;
  end

  always_comb begin
    drop_o = 1'b0;
    for (int source = 0; source < NumSources; source++) begin
      drop_o |= event_valid[source] && (event_kind[source] == EventDropped);
    end
  end

  // Register read and fold scanner share the RAM read port
  logic [CounterIndexWidth-1:0] counter_index;
  logic counter_read;
  logic fold;
  logic [ChannelIndexWidth-1:0] scan_channel;

  assign counter_index = CounterIndexWidth'(read_index_i - RegIndexWidth'(FirstCounterReg));
  assign counter_read = read_i && !read_global_i &&
      (read_index_i >= RegIndexWidth'(FirstCounterReg)) &&
      (read_index_i < RegIndexWidth'(FirstCounterReg + NumCounters));
  assign fold = !counter_read;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scan_channel <= '0;
    end else if (fold) begin
      scan_channel <= (scan_channel == ChannelIndexWidth'(NumChannels - 1)) ? '0 :
          scan_channel + 1'b1;
    end
  end

  // Pending counts
  pending_t pending;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    for (genvar index = 0; index < NumCounters; index++) begin : g_counter
      logic [1:0] hits;

      always_comb begin
        hits = '0;
        if (index < NumStatusCounters) begin
          hits = 2'(report_valid && (report_channel == ChannelIndexWidth'(ch)) &&
                    (report_status == status_e'(index)));
        end else if (index == NumStatusCounters + int'(EventWindowDiscard)) begin
          hits = 2'(discard_valid && (discard_channel == ChannelIndexWidth'(ch)));
        end else begin
          for (int source = 0; source < NumSources; source++) begin
            hits += 2'(event_valid[source] && (event_channel[source] == ChannelIndexWidth'(ch)) &&
                       (event_kind[source] == event_e'(index - NumStatusCounters)));
          end
        end
      end

      // The fold takes the whole pending count, so only this cycle's hits remain
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          pending[ch][index] <= '0;
        end else if (fold && scan_channel == ChannelIndexWidth'(ch)) begin
          pending[ch][index] <= PendingWidth'(hits);
        end else begin
          pending[ch][index] <= pending[ch][index] + PendingWidth'(hits);
        end
      end
    end
  end

  // Count RAM. A word is valid once the scanner has written it since reset, which is what clears
  // the counters without a reset of the RAM.
  logic ram_read;
  logic [ChannelIndexWidth-1:0] ram_read_channel;
  count_word_t ram_rdata;
  logic ram_write;
  logic [ChannelIndexWidth-1:0] ram_write_channel;
  count_word_t ram_wdata;
  logic [NumChannels-1:0] word_valid;

  assign ram_read = 1'b1;
  assign ram_read_channel = counter_read ? read_channel_i : scan_channel;

  sw_ram_1r1w #(
      .Depth(NumChannels),
      .Width(WordWidth)
  ) u_count_ram (
      .clk_i          (clk_i),
      .read_i         (ram_read),
      .read_address_i (ram_read_channel),
      .rdata_o        (ram_rdata),
      .write_i        (ram_write),
      .write_address_i(ram_write_channel),
      .wdata_i        (ram_wdata)
  );

  // Fold pipeline: pending snapshot and RAM read, base capture, add and write
  logic fold_read_q;
  logic [ChannelIndexWidth-1:0] fold_read_channel_q;
  pending_word_t fold_read_amount_q;
  logic fold_add_q;
  logic [ChannelIndexWidth-1:0] fold_add_channel_q;
  pending_word_t fold_add_amount_q;
  count_word_t fold_base_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fold_read_q <= 1'b0;
      fold_add_q  <= 1'b0;
      word_valid  <= '0;
    end else begin
      fold_read_q <= fold;
      fold_add_q  <= fold_read_q;
      if (fold_add_q) begin
        word_valid[fold_add_channel_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fold_read_channel_q <= scan_channel;
    fold_read_amount_q <= pending[scan_channel];
    fold_add_channel_q <= fold_read_channel_q;
    fold_add_amount_q <= fold_read_amount_q;
    fold_base_q <= word_valid[fold_read_channel_q] ? ram_rdata : '0;
  end

  always_comb begin
    for (int index = 0; index < NumCounters; index++) begin
      ram_wdata[index] = fold_base_q[index] + CounterWidth'(fold_add_amount_q[index]);
    end
  end

  assign ram_write = fold_add_q;
  assign ram_write_channel = fold_add_channel_q;

  // Register reads. The RAM still lacks the folds in the two pipeline stages, so their amounts are
  // added to the pending count of the counter read.
  logic counter_read_q;
  logic global_read_q;
  logic [CounterIndexWidth-1:0] read_counter_q;
  logic read_base_valid_q;
  logic [ExtraWidth-1:0] read_extra_q;
  logic [DataWidth-1:0] stray_count;
  logic [DataWidth-1:0] stray_read_q;
  logic [ExtraWidth-1:0] read_extra;

  always_comb begin
    read_extra = ExtraWidth'(pending[read_channel_i][counter_index]);
    if (fold_read_q && fold_read_channel_q == read_channel_i) begin
      read_extra += ExtraWidth'(fold_read_amount_q[counter_index]);
    end
    if (fold_add_q && fold_add_channel_q == read_channel_i) begin
      read_extra += ExtraWidth'(fold_add_amount_q[counter_index]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stray_count <= '0;
    end else if (stray) begin
      stray_count <= stray_count + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      counter_read_q <= 1'b0;
      global_read_q  <= 1'b0;
    end else begin
      counter_read_q <= counter_read;
      global_read_q  <= read_i && read_global_i && (read_index_i == RegStrayCount);
    end
  end

  always_ff @(posedge clk_i) begin
    read_counter_q <= counter_index;
    read_base_valid_q <= word_valid[read_channel_i];
    read_extra_q <= read_extra;
    stray_read_q <= stray_count;
  end

  always_ff @(posedge clk_i) begin
    read_data_o <= '0;
    if (global_read_q) begin
      read_data_o <= stray_read_q;
    end else if (counter_read_q) begin
      read_data_o <= (read_base_valid_q ? ram_rdata[read_counter_q] : '0) +
          DataWidth'(read_extra_q);
    end
  end

endmodule
