// Frame sync invariants: retirement order, descriptor slots, the post sequence and the UW search

module sw_fsync_chk
  import sw_pkg::*;
  import sw_fsync_pkg::LastCandidate, sw_fsync_pkg::BlockSymbols, sw_fsync_pkg::DataBlocks;
  import sw_fsync_pkg::SeenBlocks, sw_fsync_pkg::QuietBlocks, sw_fsync_pkg::HoldSymbols;
  import sw_fsync_pkg::CarrierQuietBlocks;
  import sw_fsync_pkg::SearchSymbolsMax;
  import sw_fsync_pkg::BlockWidth, sw_fsync_pkg::RunWidth, sw_fsync_pkg::search_t;
  import sw_fsync_pkg::fsync_state_e, sw_fsync_pkg::FsPreamble;
  import sw_fsync_pkg::ReferenceWidth, sw_fsync_pkg::reference_seed_t;
#(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          symbol_valid_i,
    input logic  [ChannelIndexWidth-1:0] symbol_channel_i,
    input logic                          writeback_valid_i,
    input logic  [ChannelIndexWidth-1:0] writeback_channel_i,
    input mode_e                         writeback_mode_i,
    input logic                          rearm_known_i,
    input logic  [       CountWidth-1:0] rearm_at_i,
    input logic  [       CountWidth-1:0] tau_sample_i,

    input logic                         soft_valid_i,
    input logic [ChannelIndexWidth-1:0] soft_channel_i,
    input logic [      NumChannels-1:0] soft_room_i,

    input logic                         post_valid_i,
    input logic [                  1:0] post_kind_i,
    input logic [ChannelIndexWidth-1:0] post_channel_i,
    input logic                         post_slot_i,
    input logic [                 15:0] post_symbols_i,

    input logic                         take_i,
    input logic [ChannelIndexWidth-1:0] take_channel_i,
    input logic [      NumChannels-1:0] header_ready_i,

    input logic                            allocate_i,
    input logic    [ChannelIndexWidth-1:0] allocate_channel_i,
    input logic    [      NumChannels-1:0] next_slot_i,
    input logic    [      NumChannels-1:0] free_i,
    input logic                            write_i,
    input logic    [ChannelIndexWidth-1:0] write_channel_i,
    input logic                            write_slot_i,
    input status_e                         write_status_i,
    input logic                            write_header_ok_i,

    input logic divide_start_i,
    input logic divide_busy_i,
    input logic divide_in_range_i,

    input logic                        uw_estimate_i,
    input logic signed [FreqWidth-1:0] record_freq_i,
    input logic signed [FreqWidth-1:0] writeback_freq_i,

    input logic        search_visit_i,
    input logic        confirm_i,
    input logic [15:0] search_count_i,
    input logic        writeback_found_i,
    input logic        event_valid_i,

    input logic            [ChannelIndexWidth-1:0] record_channel_i,
    input soft_t                                   record_decision_i,
    input reference_seed_t                         record_seed_i,
    input logic                                    record_early_load_i,
    input logic                                    record_found_i,
    input fsync_state_e                            writeback_state_i,
    input search_t                                 writeback_search_i
);

  localparam int unsigned Latency = 24;
  localparam int unsigned Spacing = 8;
  localparam logic [1:0] KindHeader = 2'd0;
  localparam logic [1:0] KindBurst = 2'd1;
  localparam logic [1:0] KindMarker = 2'd2;
  localparam logic [1:0] KindAbort = 2'd3;
  localparam logic [ReferenceWidth-1:0] SeedOffset = ReferenceWidth'(1) << (ReferenceWidth - 3);

  typedef enum logic [1:0] {
    BurstIdle,
    BurstFound,
    BurstHeader,
    BurstPayload
  } burst_e;

  logic [Latency-1:0] valid_history;
  logic [Latency-1:0][ChannelIndexWidth-1:0] channel_history;
  logic [NumChannels-1:0] in_flight;
  logic [1:0] allocated[NumChannels];
  burst_e burst[NumChannels];
  logic [15:0] written[NumChannels];
  logic [15:0] expected[NumChannels];
  logic [1:0] slot_of[NumChannels];
  logic [NumChannels-1:0] header_out;

  // Retirement
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight <= '0;
    end else begin
      if (writeback_valid_i) begin
        in_flight[writeback_channel_i] <= 1'b0;
      end
      if (symbol_valid_i) begin
        in_flight[symbol_channel_i] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i |-> !in_flight[symbol_channel_i]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      symbol_valid_i |=> !symbol_valid_i [* Spacing - 1]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[Latency-2:0], symbol_valid_i};
    end
    channel_history <= {channel_history[Latency-2:0], symbol_channel_i};
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i == valid_history[Latency-1]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i |-> writeback_channel_i == channel_history[Latency-1]);

  // Burst sequence per channel
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        allocated[channel] <= '0;
        burst[channel] <= BurstIdle;
        written[channel] <= '0;
        expected[channel] <= '0;
        slot_of[channel] <= '0;
      end
    end else begin
      if (soft_valid_i) begin
        written[soft_channel_i] <= written[soft_channel_i] + 1'b1;
      end
      if (allocate_i) begin
        allocated[allocate_channel_i][next_slot_i[allocate_channel_i]] <= 1'b1;
        burst[allocate_channel_i] <= BurstFound;
        written[allocate_channel_i] <= '0;
        slot_of[allocate_channel_i] <= {1'b0, next_slot_i[allocate_channel_i]};
      end
      if (post_valid_i) begin
        unique case (post_kind_i)
          KindHeader: burst[post_channel_i] <= BurstHeader;
          KindBurst: begin
            burst[post_channel_i] <= BurstPayload;
            expected[post_channel_i] <= post_symbols_i;
            written[post_channel_i] <= '0;
          end
          default: burst[post_channel_i] <= BurstIdle;
        endcase
      end
      if (write_i) begin
        allocated[write_channel_i][write_slot_i] <= 1'b0;
        burst[write_channel_i] <= BurstIdle;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      allocate_i |-> free_i[allocate_channel_i] && burst[allocate_channel_i] == BurstIdle &&
      !allocated[allocate_channel_i][next_slot_i[allocate_channel_i]]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i |-> allocated[write_channel_i][write_slot_i] && burst[write_channel_i] != BurstIdle &&
      slot_of[write_channel_i] == {1'b0, write_slot_i});

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i && write_status_i == StatusOk |-> burst[write_channel_i] == BurstPayload &&
      written[write_channel_i] + 16'(soft_valid_i && soft_channel_i == write_channel_i) ==
      expected[write_channel_i]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      soft_valid_i |-> soft_room_i[soft_channel_i] &&
      (burst[soft_channel_i] == BurstFound || burst[soft_channel_i] == BurstPayload ||
      (post_valid_i && post_kind_i == KindHeader && post_channel_i == soft_channel_i)));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_valid_i && post_kind_i == KindHeader |-> burst[post_channel_i] == BurstFound &&
      written[post_channel_i] + 1'b1 == 16'(HeaderSymbols));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_valid_i && post_kind_i == KindBurst |-> burst[post_channel_i] == BurstHeader &&
      post_symbols_i >= 16'd2 && slot_of[post_channel_i] == {1'b0, post_slot_i});

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_valid_i && post_kind_i == KindMarker |->
      (burst[post_channel_i] == BurstFound || burst[post_channel_i] == BurstHeader) &&
      write_i && write_channel_i == post_channel_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_valid_i && post_kind_i == KindAbort |-> burst[post_channel_i] == BurstPayload &&
      write_i && write_channel_i == post_channel_i);

  // Header results. One header job per channel, and none left behind by a finished burst.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      header_out <= '0;
    end else begin
      if (take_i) begin
        header_out[take_channel_i] <= 1'b0;
      end
      if (post_valid_i && post_kind_i == KindHeader) begin
        header_out[post_channel_i] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_valid_i && post_kind_i == KindHeader |-> !header_out[post_channel_i]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && writeback_mode_i != ModeTrack |-> !header_out[writeback_channel_i]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i |-> header_ready_i[take_channel_i]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i |=> !take_i || take_channel_i != $past(
      take_channel_i
  ));

  // A hold-off to a known last sample follows only a truncated report that carries the header,
  // written the cycle before
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && rearm_known_i |-> writeback_mode_i == ModeSearch &&
      $past(
      write_i && write_header_ok_i && write_status_i == StatusTruncated
  ) && $past(
      write_channel_i
  ) == writeback_channel_i);

  // The known end lies after the abandoned symbol, a flush record included
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && rearm_known_i |-> rearm_at_i > tau_sample_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) divide_start_i |-> !divide_busy_i);

  // The divider's fraction holds only for a numerator below the denominator
  assert property (@(posedge clk_i) disable iff (!rst_ni) divide_start_i |-> divide_in_range_i);

  // Soft block sums and the end rules of the search, kept here from the records alone and wide
  // enough never to wrap. The retiring visit is still in the late segment when its event and its
  // write-back leave.
  localparam int unsigned ShadowWidth = 12;
  localparam int unsigned RuleCountWidth = 3;
  localparam int unsigned ShadowSinceWidth = $clog2(HoldSymbols + 2);
  localparam logic [ShadowSinceWidth-1:0] NoCarrier = ShadowSinceWidth'(HoldSymbols + 1);
  localparam logic [SoftWidth-1:0] MostNegative = {1'b1, {(SoftWidth - 1) {1'b0}}};

  typedef logic signed [ShadowWidth-1:0] shadow_t;

  shadow_t shadow_sum_i[NumChannels];
  shadow_t shadow_sum_q[NumChannels];
  shadow_t shadow_absolute[NumChannels];
  logic [RunWidth:0] shadow_run[NumChannels];
  logic [RuleCountWidth-1:0] shadow_seen[NumChannels];
  logic [RuleCountWidth-1:0] shadow_quiet[NumChannels];
  logic shadow_quiet_carrier[NumChannels];
  logic [ShadowSinceWidth-1:0] shadow_since[NumChannels];
  logic block_end;
  shadow_t block_sum_i;
  shadow_t block_sum_q;
  shadow_t block_absolute;
  logic data_block;
  logic carrier_block;
  logic [RunWidth:0] run_next;
  logic [RuleCountWidth-1:0] seen_next;
  logic [RuleCountWidth-1:0] quiet_next;
  logic quiet_carrier_next;
  logic [ShadowSinceWidth-1:0] since_next;
  logic held;
  logic rule_end;
  logic search_end;

  always_comb begin
    logic first_symbol;
    shadow_t value_i;
    shadow_t value_q;
    shadow_t magnitude_i;
    shadow_t magnitude_q;

    first_symbol = search_count_i == '0;
    value_i = ShadowWidth'(record_decision_i.i);
    value_q = ShadowWidth'(record_decision_i.q);
    block_sum_i = (first_symbol ? '0 : shadow_sum_i[record_channel_i]) + value_i;
    block_sum_q = (first_symbol ? '0 : shadow_sum_q[record_channel_i]) + value_q;
    block_absolute = (first_symbol ? '0 : shadow_absolute[record_channel_i]) +
        (value_i < 0 ? -value_i : value_i) + (value_q < 0 ? -value_q : value_q);
    magnitude_i = block_sum_i < 0 ? -block_sum_i : block_sum_i;
    magnitude_q = block_sum_q < 0 ? -block_sum_q : block_sum_q;
    data_block = 2 * (magnitude_i + magnitude_q) < block_absolute;
    carrier_block = 4 * (magnitude_i + magnitude_q) >= 3 * block_absolute && block_absolute > 0;
    block_end = search_count_i[BlockWidth-1:0] == BlockWidth'(BlockSymbols - 1);
    run_next = first_symbol ? '0 : shadow_run[record_channel_i];
    seen_next = first_symbol ? '0 : shadow_seen[record_channel_i];
    quiet_next = first_symbol ? '0 : shadow_quiet[record_channel_i];
    quiet_carrier_next = first_symbol ? 1'b0 : shadow_quiet_carrier[record_channel_i];
    since_next = first_symbol ? NoCarrier : shadow_since[record_channel_i];
    if (since_next != NoCarrier) since_next = since_next + 1'b1;
    rule_end = 1'b0;

    // Block end
    if (block_end && data_block) begin
      run_next = run_next + 1'b1;
      if (seen_next != RuleCountWidth'(SeenBlocks)) seen_next = seen_next + 1'b1;
      quiet_next = '0;
      quiet_carrier_next = 1'b0;
      rule_end = run_next == (RunWidth + 1)'(DataBlocks);
    end else if (block_end) begin
      if (carrier_block) run_next = '0;
      if (carrier_block) since_next = '0;
      if (carrier_block) quiet_carrier_next = 1'b1;
      if (quiet_next != RuleCountWidth'(QuietBlocks + 1)) quiet_next = quiet_next + 1'b1;
      rule_end = seen_next == RuleCountWidth'(SeenBlocks) &&
          (quiet_next == RuleCountWidth'(QuietBlocks) ||
           (quiet_next == RuleCountWidth'(CarrierQuietBlocks) && quiet_carrier_next));
    end

    // Early load
    if (record_early_load_i && !quiet_carrier_next) seen_next = '0;

    // Limit and hold
    held = since_next <= ShadowSinceWidth'(HoldSymbols) &&
        search_count_i < 16'(SearchSymbolsMax);
    search_end = rule_end || (search_count_i > 16'(LastCandidate) && !held);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        shadow_sum_i[channel] <= '0;
        shadow_sum_q[channel] <= '0;
        shadow_absolute[channel] <= '0;
        shadow_run[channel] <= '0;
        shadow_seen[channel] <= '0;
        shadow_quiet[channel] <= '0;
        shadow_quiet_carrier[channel] <= 1'b0;
        shadow_since[channel] <= NoCarrier;
      end
    end else if (writeback_valid_i && search_visit_i) begin
      shadow_sum_i[record_channel_i] <= block_end ? '0 : block_sum_i;
      shadow_sum_q[record_channel_i] <= block_end ? '0 : block_sum_q;
      shadow_absolute[record_channel_i] <= block_end ? '0 : block_absolute;
      shadow_run[record_channel_i] <= run_next;
      shadow_seen[record_channel_i] <= seen_next;
      shadow_quiet[record_channel_i] <= quiet_next;
      shadow_quiet_carrier[record_channel_i] <= quiet_carrier_next;
      shadow_since[record_channel_i] <= since_next;
    end
  end

  // The block sums are sized for decisions of -7 to 7
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && search_visit_i |->
      record_decision_i.i != MostNegative && record_decision_i.q != MostNegative)
  else $error("search decision of -8");

  // End of the UW search
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && search_visit_i && confirm_i |->
      writeback_mode_i == ModeTrack && writeback_found_i)
  else $error("UW confirmation lost");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && search_visit_i && !confirm_i && !search_end |->
      writeback_mode_i == ModeTrack && !$past(
      event_valid_i
  ))
  else $error("UW search ended early");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && search_visit_i && !confirm_i && search_end |->
      writeback_mode_i == ModeSearch && $past(
      event_valid_i
  ))
  else $error("end rule did not end the UW search");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i |-> search_visit_i && !confirm_i && search_end)
  else $error("UW miss without its cause");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_i && search_count_i <= 16'(LastCandidate) |->
      block_end && search_count_i >= 16'((SeenBlocks + CarrierQuietBlocks) * BlockSymbols - 1))
  else $error("early UW miss off a block end");

  // The sums that a search carries on, in the bits it shares with the payload view
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && writeback_mode_i == ModeTrack && writeback_state_i == FsPreamble |->
      search_visit_i && writeback_search_i.data_blocks < RunWidth'(DataBlocks) &&
      {1'b0, writeback_search_i.data_blocks} == run_next &&
      ShadowWidth'(writeback_search_i.sum_i) == (block_end ? '0 : block_sum_i) &&
      ShadowWidth'(writeback_search_i.sum_q) == (block_end ? '0 : block_sum_q) &&
      ShadowWidth'(writeback_search_i.absolute_sum) == (block_end ? '0 : block_absolute))
  else $error("UW search sums lost");

  // Seeds come only on search records while no UW is found, and a seeded symbol that goes on
  // searching leaves the reference open at the seed's preamble point, at full weight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && record_seed_i.valid |-> search_visit_i && !record_found_i)
  else $error("preamble reference seed outside a search");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && writeback_mode_i == ModeTrack && writeback_state_i == FsPreamble &&
      record_seed_i.valid |->
      writeback_search_i.preamble.phase == record_seed_i.angle - SeedOffset &&
      writeback_search_i.preamble.count == '1 && writeback_search_i.preamble.score == '0 &&
      !writeback_search_i.preamble.closed)
  else $error("preamble reference not reseeded");

  // Only the UW frequency step of a burst without the preamble estimate moves the loop frequency
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid_i && !uw_estimate_i |-> writeback_freq_i == record_freq_i);

endmodule

bind sw_frame_sync sw_fsync_chk #(
    .NumChannels(NumChannels)
) u_fsync_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .symbol_valid_i     (symbol.valid),
    .symbol_channel_i   (symbol.channel),
    .writeback_valid_i  (writeback.valid),
    .writeback_channel_i(writeback.channel),
    .writeback_mode_i   (writeback.mode),
    .rearm_known_i      (writeback.rearm_known),
    .rearm_at_i         (writeback.rearm_at),
    .tau_sample_i       (late.tau_position[CountWidth+MuWidth-1:MuWidth]),
    .soft_valid_i       (soft_ring.valid),
    .soft_channel_i     (soft_ring.channel),
    .soft_room_i        (soft_ring.room),
    .post_valid_i       (post.valid),
    .post_kind_i        (post.kind),
    .post_channel_i     (post.channel),
    .post_slot_i        (post.slot),
    .post_symbols_i     (post.symbols),
    .take_i             (header.take),
    .take_channel_i     (header.take_channel),
    .header_ready_i     (header.ready),
    .allocate_i         (descriptor.allocate),
    .allocate_channel_i (descriptor.allocate_channel),
    .next_slot_i        (descriptor.next_slot),
    .free_i             (descriptor.free),
    .write_i            (descriptor.write),
    .write_channel_i    (descriptor.write_channel),
    .write_slot_i       (descriptor.write_slot),
    .write_status_i     (descriptor.write_data.status),
    .write_header_ok_i  (descriptor.write_data.header_ok),
    .divide_start_i     (u_peak.divide_start),
    .divide_busy_i      (u_peak.u_divider.busy_o),
    .divide_in_range_i  (u_peak.numerator < u_peak.denominator),
    .uw_estimate_i      (outcome.found && !preamble_loaded),
    .record_freq_i      (late.ctx.carrier.freq),
    .writeback_freq_i   (writeback.ctx.carrier.freq),
    .search_visit_i     (late.ctx.fsync.state == FsPreamble && !late.flush),
    .confirm_i          (late.confirm),
    .search_count_i     (late.ctx.fsync.symbol_count),
    .writeback_found_i  (writeback.ctx.fsync.uw_found),
    .event_valid_i      (events.valid),
    .record_channel_i   (late.channel),
    .record_decision_i  (late.decision),
    .record_seed_i      (late.seed),
    .record_early_load_i(late.early_load),
    .record_found_i     (late.ctx.fsync.uw_found),
    .writeback_state_i  (writeback.ctx.fsync.state),
    .writeback_search_i (writeback.ctx.fsync.progress.search)
);
