// Frame sync, the last stage of the demodulator pipeline. Every symbol record passes a fixed
// 24-cycle pipeline and retires as one write-back, in order. While a channel searches, the
// record feeds the UW correlator, and a confirmed peak yields the TOA, the rotation and a timing
// and phase preset. After the UW the decisions go to the soft ring, and the burst ends after its
// payload length, on a header failure or on a truncation.

module sw_frame_sync
  import sw_pkg::CountWidth, sw_pkg::EsN0Width, sw_pkg::FreqWidth, sw_pkg::HeaderSymbols;
  import sw_pkg::IssueSamples, sw_pkg::SoftWidth, sw_pkg::StepWidth, sw_pkg::ToaWidth;
  import sw_pkg::soft_t, sw_pkg::header_t, sw_pkg::mode_e, sw_pkg::status_e;
  import sw_pkg::ModeTrack, sw_pkg::ModeSearch, sw_pkg::EventUwMiss;
  import sw_pkg::StatusOk, sw_pkg::StatusHdrFail, sw_pkg::StatusTruncated;
  import sw_demod_pkg::MuWidth, sw_demod_pkg::PhaseWidth;
  import sw_demod_pkg::LevelWidth, sw_demod_pkg::RailSumWidth;
  import sw_fsync_pkg::*;
  import sw_ctx_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    sw_symbol_if.sink      symbol,
    sw_writeback_if.source writeback,
    sw_soft_if.writer      soft_ring,
    sw_post_if.source      post,
    sw_header_if.user      header,
    sw_descriptor_if.user  descriptor,
    sw_event_if.source     events
);

  localparam int unsigned ChannelIndexWidth = $clog2(NumChannels);
  localparam int unsigned Stages = 23;
  localparam int unsigned HalfCount = CountWidth / 2;
  // Fraction bits of the demodulator's amplitude, which is the window level's sum of two rails
  localparam int unsigned AmplitudeFraction = LevelWidth - RailSumWidth;

  typedef post.post_e post_kind_e;

  // Post kinds in the encoding of sw_post_if
  localparam post_kind_e KindHeader = post_kind_e'(2'd0);
  localparam post_kind_e KindBurst = post_kind_e'(2'd1);
  localparam post_kind_e KindMarker = post_kind_e'(2'd2);
  localparam post_kind_e KindAbort = post_kind_e'(2'd3);

  typedef enum logic [2:0] {
    StepSearch,
    StepPreset,
    StepTrack,
    StepEnd,
    StepLeave
  } step_select_e;

  // One symbol record on its way through the pipeline, with the results gathered for it
  typedef struct packed {
    logic [ChannelIndexWidth-1:0] channel;
    logic flush;
    logic locked;
    logic signed [EsN0Width-1:0] esn0;
    soft_t decision;
    logic [CountWidth+MuWidth-1:0] tau_position;
    step_t step;
    reference_seed_t seed;
    logic early_load;
    ctx_t ctx;
    logic signed [FreqWidth:0] freq_total;
    logic signed [31:0] freq_hz;
    logic header_ok;
    header_t header;
    logic [15:0] payload_symbols;
    logic confirm;
    search_t search;
    block_state_t blocks;
    logic data_run;
  } visit_t;

  // What the visit does, from t = 20
  typedef struct packed {
    fsync_ctx_t fsync;
    mode_e mode;
    logic flush;
    logic rearm_wait;
    logic rearm_known;
    logic wait_header;
    logic wait_descriptor;
    step_t step;
    logic found;
    logic miss;
    logic soft_write;
    logic post_valid;
    post_kind_e post_kind;
    status_e post_status;
    logic take;
    logic hold_for_header;
    logic report;
    status_e report_status;
    logic report_header_ok;
    header_t report_header;
    logic report_freq_now;
  } outcome_t;

  logic [Stages-1:0] stage;
  visit_t incoming;
  visit_t early;
  visit_t middle;
  visit_t late;
  outcome_t outcome;
  outcome_t decision;

  // Correlator and peak results
  logic [SignalLevelWidth-1:0] level;
  logic [MagnitudeWidth-1:0] threshold;
  logic signed [WindowSoftWidth-1:0] carry_soft;
  metric_t metric_symbol[NumPhases];
  metric_t metric_half[NumPhases];
  metric_t first_symbol[NumPhases];
  metric_t first_half[NumPhases];
  metric_t best_first_m;
  metric_t best_first_y;
  logic [MagnitudeWidth-1:0] best_magnitude;
  logic [1:0] best_phase;
  logic best_half;
  logic best_negative;
  logic confirm;
  logic signed [DeltaWidth-1:0] delta;
  logic signed [PhaseWidth-1:0] angle;
  logic signed [PhaseWidth-1:0] first_angle;

  // Preamble reference after this symbol, and the rotation reported at the UW
  reference_t reference_next;
  reference_t narrow_next;
  logic first_candidate;
  logic [1:0] reported_rotation;

  // Header, frequency and timing results
  logic header_ok;
  header_t header_decoded;
  logic [15:0] payload_symbols;
  logic signed [FreqWidth:0] freq_total;
  logic signed [RateWidth+1:0] hz_product;
  logic [StepWidth-1:0] preset_advance;
  logic [MuWidth-1:0] preset_mu;
  logic [ToaWidth-1:0] toa;
  logic [PhaseWidth-1:0] preset_phase;
  logic signed [FreqWidth-1:0] preset_freq;

  // Soft block sums of the search after this symbol
  search_t search_sums;
  search_t search_next;
  block_state_t blocks_next;
  logic data_run;

  // A UW confirmed past the last candidate belongs to a preamble that began after tracking did,
  // so the preamble estimate was taken on some other carrier and the UW path stands in for it
  logic preamble_loaded;

  // Flushed while its header job was still out
  logic holding;

  // Sample after the last one of a payload, for the hold-off after a truncation
  logic [CountWidth-1:0] rearm_at;
  logic rearm_carry;

  // The fetch base is also in tau_position, which is what we use
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CountWidth-1:0] unused_base_count;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_base_count = symbol.symbol.base_count;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage <= '0;
    end else begin
      stage <= {stage[Stages-2:0], symbol.valid};
    end
  end

  // First symbol of a burst starts a fresh context from the acquisition result
  always_comb begin
    incoming = '0;
    incoming.channel = ChannelIndexWidth'(symbol.channel);
    incoming.flush = symbol.symbol.flush;
    incoming.locked = symbol.symbol.locked;
    incoming.esn0 = symbol.symbol.esn0;
    incoming.decision = symbol.symbol.decision;
    incoming.tau_position = symbol.symbol.tau_position;
    incoming.step = symbol.symbol.step;
    incoming.seed = symbol.symbol.seed;
    incoming.early_load = symbol.symbol.early_load;
    incoming.ctx = symbol.symbol.ctx;
    if (symbol.symbol.first) begin
      incoming.ctx.fsync = '0;
      incoming.ctx.fsync.state = FsPreamble;
      incoming.ctx.fsync.uw_select = symbol.symbol.init.uw_select;
      incoming.ctx.fsync.coarse_freq = symbol.symbol.init.coarse_freq;
      incoming.ctx.fsync.sym_rate = RateWidth'(symbol.symbol.init.sym_rate);
      incoming.ctx.fsync.blocks.since_carrier = '1;
    end
  end

  sw_uw_correlator #(
      .NumChannels(NumChannels)
  ) u_correlator (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (symbol.valid),
      .channel_i      (incoming.channel),
      .search_i       ((incoming.ctx.fsync.state == FsPreamble) && !incoming.flush),
      .first_i        (symbol.symbol.first),
      .symbol_count_i (incoming.ctx.fsync.symbol_count),
      .uw_select_i    (incoming.ctx.fsync.uw_select),
      .level_i        (incoming.ctx.fsync.level),
      .restart_i      (symbol.symbol.level_restart),
      .restart_level_i(SignalLevelWidth'(incoming.ctx.carrier.amplitude >> AmplitudeFraction)),
      .carry_soft_i   (incoming.ctx.fsync.carry_soft),
      .interp_i       (symbol.symbol.interp),
      .level_o        (level),
      .threshold_o    (threshold),
      .carry_soft_o   (carry_soft),
      .metric_symbol_o(metric_symbol),
      .metric_half_o  (metric_half),
      .first_symbol_o (first_symbol),
      .first_half_o   (first_half)
  );

  sw_fsync_header #(
      .MaxDepth(MaxDepth)
  ) u_header (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (stage[0]),
      .bits_i     (header.bits[early.channel]),
      .header_ok_o(header_ok),
      .header_o   (header_decoded),
      .symbols_o  (payload_symbols)
  );

  // Frequency offset in Hz, (coarse + loop) cycles per symbol times the symbol rate
  always_ff @(posedge clk_i) begin
    if (stage[0]) begin
      freq_total <= (FreqWidth + 1)'(early.ctx.fsync.coarse_freq) +
          (FreqWidth + 1)'(early.ctx.carrier.freq);
    end
  end

  sw_multiplier #(
      .AWidth     (FreqWidth + 1),
      .BWidth     (RateWidth + 1),
      .SplitWidth (RateWidth / 2),
      .ResultLsb  (FreqWidth),
      .ResultWidth(RateWidth + 2)
  ) u_hz (
      .clk_i    (clk_i),
      .a_i      (freq_total),
      .b_i      ($signed({1'b0, early.ctx.fsync.sym_rate})),
      .product_o(hz_product)
  );

  // Soft block sums, this symbol added at t = 0
  always_comb begin
    logic [SoftWidth-2:0] magnitude_i;
    logic [SoftWidth-2:0] magnitude_q;

    magnitude_i = early.decision.i[SoftWidth-1] ? (SoftWidth - 1)'(-early.decision.i) :
        (SoftWidth - 1)'(early.decision.i);
    magnitude_q = early.decision.q[SoftWidth-1] ? (SoftWidth - 1)'(-early.decision.q) :
        (SoftWidth - 1)'(early.decision.q);

    search_sums = '0;
    search_sums.data_blocks = early.ctx.fsync.progress.search.data_blocks;
    search_sums.sum_i = early.ctx.fsync.progress.search.sum_i + BlockSumWidth'(early.decision.i);
    search_sums.sum_q = early.ctx.fsync.progress.search.sum_q + BlockSumWidth'(early.decision.q);
    search_sums.absolute_sum = early.ctx.fsync.progress.search.absolute_sum +
        AbsoluteSumWidth'(magnitude_i) + AbsoluteSumWidth'(magnitude_q);
  end

  // Block decision at t = 1. A block ends with its sums cleared for the next one.
  always_comb begin
    logic [BlockSumWidth-2:0] magnitude_i;
    logic [BlockSumWidth-2:0] magnitude_q;
    logic [AbsoluteSumWidth:0] spread;
    logic [AbsoluteSumWidth+2:0] spread_times_four;
    logic [AbsoluteSumWidth+2:0] magnitude_times_three;
    logic block_end;
    logic data_block;
    logic carrier_block;
    block_state_t blocks;

    magnitude_i = early.search.sum_i[BlockSumWidth-1] ? (BlockSumWidth - 1)'(-early.search.sum_i) :
        (BlockSumWidth - 1)'(early.search.sum_i);
    magnitude_q = early.search.sum_q[BlockSumWidth-1] ? (BlockSumWidth - 1)'(-early.search.sum_q) :
        (BlockSumWidth - 1)'(early.search.sum_q);
    spread = (AbsoluteSumWidth + 1)'(magnitude_i) + (AbsoluteSumWidth + 1)'(magnitude_q);
    spread_times_four = {spread, 2'b00};
    magnitude_times_three = (AbsoluteSumWidth + 3)'(early.search.absolute_sum) +
        (AbsoluteSumWidth + 3)'({early.search.absolute_sum, 1'b0});
    block_end = early.ctx.fsync.symbol_count[BlockWidth-1:0] == BlockWidth'(BlockSymbols - 1);
    data_block = {spread, 1'b0} < (AbsoluteSumWidth + 2)'(early.search.absolute_sum);
    carrier_block = (spread_times_four >= magnitude_times_three) && (early.search.absolute_sum != '0);

    blocks = early.ctx.fsync.blocks;
    search_next = early.search;
    data_run = 1'b0;

    // Symbols since the last carrier block, saturating above the hold
    if (block_end && carrier_block) begin
      blocks.since_carrier = '0;
    end else if (blocks.since_carrier != '1) begin
      blocks.since_carrier = blocks.since_carrier + 1'b1;
    end

    if (block_end) begin
      search_next.sum_i = '0;
      search_next.sum_q = '0;
      search_next.absolute_sum = '0;
      if (data_block) begin
        search_next.data_blocks = early.search.data_blocks + 1'b1;
        blocks.quiet = '0;
        blocks.quiet_carrier = 1'b0;
        if (blocks.data_seen != SeenWidth'(SeenBlocks)) begin
          blocks.data_seen = blocks.data_seen + 1'b1;
        end
        data_run = early.search.data_blocks == RunWidth'(DataBlocks - 1);
      end else begin
        if (carrier_block) begin
          search_next.data_blocks = '0;
          blocks.quiet_carrier = 1'b1;
        end
        if (blocks.quiet != QuietWidth'(QuietBlocks)) begin
          blocks.quiet = blocks.quiet + 1'b1;
        end
        data_run = (early.ctx.fsync.blocks.data_seen == SeenWidth'(SeenBlocks)) &&
            ((early.ctx.fsync.blocks.quiet == QuietWidth'(QuietBlocks - 1)) ||
             ((early.ctx.fsync.blocks.quiet == QuietWidth'(CarrierQuietBlocks - 1)) &&
              blocks.quiet_carrier));
      end
    end

    // Data blocks that no carrier block has followed when the loop takes the early frequency may
    // be a preamble turned by the coarse error, so they are forgotten
    if (early.early_load && !blocks.quiet_carrier) begin
      blocks.data_seen = '0;
    end
    blocks_next = blocks;
  end

  // A search past its last candidate holds while a carrier block ended recently
  function automatic logic search_held(input logic [15:0] count,
                                       input logic [SinceWidth-1:0] since_carrier);
    return (count <= 16'(LastCandidate)) ||
        ((since_carrier <= SinceWidth'(HoldSymbols)) && (count < 16'(SearchSymbolsMax)));
  endfunction

  // Early segment, t = 0 to 7
  always_ff @(posedge clk_i) begin
    if (symbol.valid) begin
      early <= incoming;
    end else begin
      if (stage[0]) begin
        early.search <= search_sums;
      end
      if (stage[1]) begin
        early.freq_total <= freq_total;
        early.search <= search_next;
        early.blocks <= blocks_next;
        early.data_run <= data_run;
      end
      if (stage[2]) begin
        early.ctx.fsync.level <= level;
      end
      if (stage[3]) begin
        early.ctx.fsync.carry_soft <= carry_soft;
        early.freq_hz <= 32'(hz_product);
      end
      if (stage[6]) begin
        early.header_ok <= header_ok;
        early.header <= header_decoded;
        early.payload_symbols <= payload_symbols;
      end
    end
  end

  sw_uw_peak u_peak (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .metrics_valid_i (stage[7]),
      .metric_symbol_i (metric_symbol),
      .metric_half_i   (metric_half),
      .symbol_history_i(early.ctx.fsync.symbol_history),
      .half_history_i  (early.ctx.fsync.half_history),
      .peak_phase_i    (early.ctx.fsync.peak_phase),
      .peak_half_i     (early.ctx.fsync.peak_half),
      .peak_negative_i (early.ctx.fsync.peak_negative),
      .first_symbol_i  (first_symbol),
      .first_half_i    (first_half),
      .first_m_i       (early.ctx.fsync.first_m),
      .first_y_i       (early.ctx.fsync.first_y),
      .first_history_i (early.ctx.fsync.first_history),
      .decide_i        (stage[9]),
      .threshold_i     (threshold),
      .peak_magnitude_i(middle.ctx.fsync.peak_magnitude),
      .best_magnitude_o(best_magnitude),
      .best_phase_o    (best_phase),
      .best_half_o     (best_half),
      .best_negative_o (best_negative),
      .best_first_m_o  (best_first_m),
      .best_first_y_o  (best_first_y),
      .confirm_o       (confirm),
      .delta_o         (delta),
      .angle_o         (angle),
      .first_angle_o   (first_angle)
  );

  // Middle segment, t = 8 to 15. The previous candidate is read at t = 9, so this visit's
  // candidate replaces it only afterwards.
  always_ff @(posedge clk_i) begin
    if (stage[7]) begin
      middle <= early;
    end else if (stage[10]) begin
      logic [15:0] count;
      count = middle.ctx.fsync.symbol_count;
      middle.confirm <= confirm;
      for (int offset = 0; offset < SymbolHistory; offset++) begin
        middle.ctx.fsync.symbol_history[offset] <= (offset < SymbolHistory - NumPhases) ?
            middle.ctx.fsync.symbol_history[offset+NumPhases] :
            metric_symbol[offset-(SymbolHistory-NumPhases)];
      end
      for (int offset = 0; offset < HalfHistory; offset++) begin
        middle.ctx.fsync.half_history[offset] <= (offset < HalfHistory - NumPhases) ?
            middle.ctx.fsync.half_history[offset+NumPhases] :
            metric_half[offset-(HalfHistory-NumPhases)];
      end
      if (count >= 16'(FirstCandidate) && search_held(count, middle.blocks.since_carrier)) begin
        middle.ctx.fsync.peak_magnitude <= best_magnitude;
      end else begin
        middle.ctx.fsync.peak_magnitude <= '0;
      end
      middle.ctx.fsync.peak_phase <= best_phase;
      middle.ctx.fsync.peak_half <= best_half;
      middle.ctx.fsync.peak_negative <= best_negative;
      middle.ctx.fsync.first_m <= best_first_m;
      middle.ctx.fsync.first_y <= best_first_y;
      for (int index = 0; index < FirstHistory; index++) begin
        middle.ctx.fsync.first_history[index] <= first_symbol[NumPhases-FirstHistory+index];
      end
      // The peak unit decides on every visit, so a stale candidate can confirm after the UW
      if (confirm && (middle.ctx.fsync.state == FsPreamble)) begin
        middle.ctx.fsync.rotation   <= {middle.ctx.fsync.peak_negative, middle.ctx.fsync.peak_half};
        middle.ctx.fsync.peak_phase <= middle.ctx.fsync.peak_phase;
        middle.ctx.fsync.peak_half  <= middle.ctx.fsync.peak_half;
      end
    end
  end

  assign preamble_loaded = late.ctx.carrier.loaded &&
      (late.ctx.fsync.symbol_count <= 16'(LastCandidate + 1));

  // A UW found at the first candidate starts on tracked symbol 1 and takes the narrow reference
  assign first_candidate = late.ctx.fsync.symbol_count == 16'(FirstCandidate + 1);

  sw_uw_reference u_reference (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (symbol.valid),
      .point_i            (symbol.symbol.interp[0]),
      .derotation_i       (symbol.symbol.phase_tau),
      .nco_i              ({symbol.symbol.ctx.carrier.phase, symbol.symbol.ctx.carrier.phase_fraction}),
      .hold_i             (stage[7]),
      .measure_i          (stage[13]),
      .symbol_count_i     (middle.ctx.fsync.symbol_count),
      .seed_i             (middle.seed),
      .reference_i        (middle.ctx.fsync.progress.search.preamble),
      .reference_o        (reference_next),
      .narrow_i           (middle.ctx.fsync.narrow_reference),
      .narrow_o           (narrow_next),
      .anchor_i           (stage[19]),
      .report_i           (stage[20]),
      .rotation_i         (late.ctx.fsync.rotation),
      .angle_i            (angle),
      .first_angle_i      (first_angle),
      .confirm_phase_i    (first_candidate ? late.ctx.fsync.narrow_reference.phase :
                                             late.ctx.fsync.progress.search.preamble.phase),
      .confirm_closed_i   (first_candidate ? late.ctx.fsync.narrow_reference.closed :
                                             late.ctx.fsync.progress.search.preamble.closed),
      .confirm_age_i      (first_candidate ? late.ctx.fsync.narrow_reference.score :
                                             late.ctx.fsync.progress.search.preamble.score),
      .rotation_o         (reported_rotation)
  );

  // Late segment, t = 16 to 23, timing results from t = 21
  always_ff @(posedge clk_i) begin
    if (stage[15]) begin
      late <= middle;
    end
  end

  // The payload's last sample is nearest the Q-rail instant of its last symbol, projected from
  // this symbol at four samples per symbol. The 48-bit add is split over two cycles.
  always_ff @(posedge clk_i) begin
    logic [HalfCount:0] low;
    if (stage[16]) begin
      low = {1'b0, late.tau_position[MuWidth+:HalfCount]} +
          (HalfCount + 1)'({late.ctx.fsync.progress.payload.remaining - 1'b1, 2'b11}) +
          (HalfCount + 1)'(late.tau_position[MuWidth-1]);
      rearm_carry <= low[HalfCount];
      rearm_at[HalfCount-1:0] <= low[HalfCount-1:0];
    end
    if (stage[17]) begin
      rearm_at[CountWidth-1:HalfCount] <=
          late.tau_position[MuWidth+HalfCount+:CountWidth-HalfCount] +
          (CountWidth - HalfCount)'(rearm_carry);
    end
  end

  sw_uw_timing u_timing (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (stage[19]),
      .delta_i        (delta),
      .phase_i        (late.ctx.fsync.peak_phase),
      .half_i         (late.ctx.fsync.peak_half),
      .tau_sample_i   (late.tau_position[CountWidth+MuWidth-1:MuWidth]),
      .tau_fraction_i (late.tau_position[MuWidth-1-:SubWidth]),
      .fetch_offset_i (late.ctx.fsync.fetch_offset),
      .freq_i         (late.freq_total),
      .carrier_phase_i(late.ctx.carrier.phase),
      .rotation_i     (late.ctx.fsync.rotation),
      .angle_i        (angle),
      .first_angle_i  (first_angle),
      .estimate_i     (!preamble_loaded),
      .loop_freq_i    (late.ctx.carrier.freq),
      .advance_o      (preset_advance),
      .mu_o           (preset_mu),
      .toa_o          (toa),
      .carrier_phase_o(preset_phase),
      .loop_freq_o    (preset_freq)
  );

  // Visit outcome
  always_comb begin
    fsync_ctx_t fsync;
    logic [4:0] total;
    logic [2:0] lag;
    logic payload_posted;
    logic end_burst;
    step_select_e step_select;

    fsync = late.ctx.fsync;
    decision = '0;
    decision.mode = ModeTrack;
    step_select = StepTrack;
    decision.step = late.step;
    decision.report_header = late.ctx.fsync.header;
    payload_posted = (fsync.state == FsPayload) || (fsync.state == FsFinal);
    end_burst = 1'b0;

    unique case (fsync.state)
      FsPreamble: begin
        if (late.flush) begin
          decision.mode = ModeSearch;
          step_select   = StepLeave;
        end else if (late.confirm) begin
          decision.found = 1'b1;
          step_select = StepPreset;
          fsync.state = FsHeader;
          fsync.uw_found = 1'b1;
          fsync.symbol_count = '0;
          fsync.fetch_offset = '0;
        end else if (!search_held(fsync.symbol_count, late.blocks.since_carrier) || late.data_run) begin
          decision.miss = 1'b1;
          decision.mode = ModeSearch;
          decision.rearm_wait = 1'b1;
          step_select = StepLeave;
        end else begin
          decision.wait_descriptor = 1'b1;
          step_select = StepSearch;
          fsync.symbol_count = fsync.symbol_count + 1'b1;
          fsync.progress.search = late.search;
          fsync.progress.search.preamble = reference_next;
          fsync.narrow_reference = narrow_next;
          fsync.blocks = late.blocks;
        end
      end

      FsHeader: begin
        if (late.flush || !late.locked) begin
          end_burst = 1'b1;
        end else begin
          decision.soft_write = 1'b1;
          fsync.symbol_count  = fsync.symbol_count + 1'b1;
          if (fsync.symbol_count == 16'(HeaderSymbols)) begin
            decision.post_valid = 1'b1;
            decision.post_kind = KindHeader;
            decision.wait_header = 1'b1;
            fsync.state = FsWaitHead;
          end
        end
      end

      FsWaitHead: begin
        decision.take = 1'b1;
        if (late.flush || !late.locked) begin
          end_burst = 1'b1;
          decision.hold_for_header = 1'b1;
        end else if (!late.header_ok) begin
          decision.post_valid = 1'b1;
          decision.post_kind = KindMarker;
          decision.post_status = StatusHdrFail;
          decision.report = 1'b1;
          decision.report_status = StatusHdrFail;
          decision.report_header = late.header;
          decision.report_freq_now = 1'b1;
          decision.mode = ModeSearch;
          decision.rearm_wait = 1'b1;
          step_select = StepLeave;
        end else begin
          decision.post_valid = 1'b1;
          decision.post_kind = KindBurst;
          decision.report_header = late.header;
          decision.soft_write = 1'b1;
          fsync.header = late.header;
          fsync.progress.payload.remaining = late.payload_symbols - 1'b1;
          fsync.progress.payload.freq_hz = late.freq_hz;
          fsync.state = FsPayload;
        end
      end

      FsPayload: begin
        if (late.flush || !late.locked) begin
          end_burst = 1'b1;
        end else begin
          decision.soft_write = 1'b1;
          fsync.progress.payload.remaining = fsync.progress.payload.remaining - 1'b1;
        end
      end

      FsFinal: begin
        if (late.flush || !late.locked) begin
          end_burst = 1'b1;
        end else begin
          decision.soft_write = 1'b1;
          decision.report = 1'b1;
          decision.report_status = StatusOk;
          decision.report_header_ok = 1'b1;
          decision.mode = ModeSearch;
          step_select = StepEnd;
        end
      end

      FsDrain: begin
        decision.take = 1'b1;
        decision.hold_for_header = 1'b1;
        decision.mode = ModeSearch;
        decision.rearm_wait = 1'b1;
        step_select = StepLeave;
      end

      default: begin
        end_burst = 1'b1;
      end
    endcase

    // The next symbol is the last one, so it issues once its decision samples are in
    if (!end_burst && (decision.mode == ModeTrack) && (fsync.state == FsPayload) &&
        (fsync.progress.payload.remaining == 16'd1)) begin
      fsync.state = FsFinal;
      decision.step.need = late.step.need - 1'b1;
    end

    // Truncation after the UW
    if (end_burst) begin
      decision.post_valid = 1'b1;
      decision.post_kind = payload_posted ? KindAbort : KindMarker;
      decision.post_status = StatusTruncated;
      decision.report = 1'b1;
      decision.report_status = StatusTruncated;
      decision.report_header_ok = payload_posted;
      decision.report_header = payload_posted ? late.ctx.fsync.header : '0;
      decision.report_freq_now = !payload_posted;
      decision.mode = ModeSearch;
      decision.rearm_wait = 1'b1;
      decision.rearm_known = payload_posted;
      step_select = StepLeave;
    end

    // A drained burst leaves as the flush that started the drain
    if (decision.mode == ModeSearch) begin
      decision.flush = late.flush || (late.ctx.fsync.state == FsDrain);
      decision.rearm_wait = decision.rearm_wait || decision.flush;
      fsync.state = FsPreamble;
      fsync.uw_found = 1'b0;
    end

    // Fetch steps. The demodulator proposes its next fetch relative to this visit's base.
    total = 5'(late.step.advance) + 5'(late.step.fetch_offset) + 5'(late.ctx.fsync.fetch_offset);
    lag   = (total > 5'(SearchLag)) ? 3'(SearchLag) : total[2:0];
    unique case (step_select)
      StepSearch: begin
        decision.step.advance = StepWidth'(total - 5'(lag));
        decision.step.fetch_offset = lag;
        decision.step.need = late.step.need - StepWidth'(late.step.fetch_offset) + StepWidth'(lag);
        fsync.fetch_offset = lag;
      end
      StepEnd: begin
        decision.step.advance = StepWidth'(5) + StepWidth'(late.tau_position[MuWidth-1]) +
            StepWidth'(late.ctx.fsync.fetch_offset);
        decision.step.fetch_offset = '0;
        decision.step.need = StepWidth'(IssueSamples);
      end
      StepLeave: begin
        decision.step.advance = StepWidth'(total);
        decision.step.fetch_offset = '0;
        decision.step.need = StepWidth'(IssueSamples);
      end
      default: begin
      end
    endcase

    decision.fsync = fsync;
  end

  always_ff @(posedge clk_i) begin
    if (stage[19]) begin
      outcome <= decision;
    end
  end

  // PostBurst goes out a cycle ahead of payload symbol 0, every other post with its symbol
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      post.valid <= 1'b0;
    end else begin
      post.valid <= 1'b0;
      if (stage[20] && outcome.post_valid && (outcome.post_kind == KindBurst)) begin
        post.valid <= 1'b1;
      end
      if (stage[21] && outcome.post_valid && (outcome.post_kind != KindBurst)) begin
        post.valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage[20] || stage[21]) begin
      post.kind <= outcome.post_kind;
      post.channel <= late.channel;
      post.slot <= late.ctx.fsync.slot;
      post.symbols <= late.payload_symbols;
      post.header <= outcome.report_header;
      post.status <= outcome.post_status;
    end
  end

  // Soft symbol, report descriptor, slot allocation, header take and events
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      soft_ring.valid <= 1'b0;
      descriptor.write <= 1'b0;
      descriptor.allocate <= 1'b0;
      events.valid <= 1'b0;
    end else begin
      soft_ring.valid <= stage[21] && outcome.soft_write;
      descriptor.write <= stage[21] && outcome.report;
      descriptor.allocate <= stage[21] && outcome.found;
      events.valid <= stage[21] && outcome.miss;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage[21]) begin
      soft_ring.channel <= late.channel;
      soft_ring.data <= late.decision;
      descriptor.write_channel <= late.channel;
      descriptor.allocate_channel <= late.channel;
      descriptor.write_slot <= late.ctx.fsync.slot;
      descriptor.write_data.toa <= late.ctx.fsync.toa;
      descriptor.write_data.freq_hz <= outcome.report_freq_now ? late.freq_hz :
          late.ctx.fsync.progress.payload.freq_hz;
      descriptor.write_data.esn0 <= late.esn0;
      descriptor.write_data.rotation <= late.ctx.fsync.rotation;
      descriptor.write_data.header_ok <= outcome.report_header_ok;
      descriptor.write_data.header <= outcome.report_header;
      descriptor.write_data.status <= outcome.report_status;
      events.channel <= late.channel;
    end
  end

  assign events.kind = EventUwMiss;

  // Header take. A burst flushed before its header result is back keeps the channel in FsDrain
  // until the result arrives and is taken here. The Viterbi holds one header job per channel, so
  // the next burst must not post its header while this one is still out.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      header.take <= 1'b0;
      header.take_channel <= '0;
    end else begin
      header.take <= stage[21] && outcome.take && header.ready[late.channel];
      if (stage[21]) begin
        header.take_channel <= late.channel;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage[21]) begin
      holding <= outcome.hold_for_header && !header.ready[late.channel];
    end
  end

  // Write-back
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      writeback.valid <= 1'b0;
    end else begin
      writeback.valid <= stage[22];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage[22]) begin
      ctx_t  ctx;
      step_t step;
      ctx = late.ctx;
      ctx.fsync = outcome.fsync;
      step = outcome.step;
      if (outcome.found) begin
        ctx.fsync.toa = toa;
        ctx.fsync.slot = descriptor.next_slot[late.channel];
        ctx.timing.mu = preset_mu;
        ctx.carrier.phase = preset_phase;
        ctx.carrier.freq = preset_freq;
        ctx.carrier.loaded = preamble_loaded;
        ctx.fsync.rotation = reported_rotation;
        step.advance = preset_advance;
        step.fetch_offset = '0;
        step.need = StepWidth'(IssueSamples);
      end

      // Stay in track without moving the cursor until the header result can be taken
      if (holding) begin
        ctx.fsync.state = FsDrain;
        step.advance = '0;
        step.fetch_offset = '0;
        step.need = StepWidth'(IssueSamples);
      end

      writeback.channel <= late.channel;
      writeback.ctx <= ctx;
      writeback.mode <= holding ? ModeTrack : outcome.mode;
      writeback.step <= step;
      writeback.flush <= outcome.flush && !holding;
      writeback.rearm_wait <= outcome.rearm_wait && !holding;
      writeback.rearm_known <= outcome.rearm_known && !holding;
      writeback.rearm_at <= rearm_at;
      writeback.wait_header <= outcome.wait_header || holding;
      writeback.wait_descriptor <= outcome.wait_descriptor;
    end
  end

endmodule
