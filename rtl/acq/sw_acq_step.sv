// Acquisition step pipeline. A step enters with a pulled sample, a spectrum result or a control
// request, picks up its channel's view, window and state on the way down, and is decided at the
// last stage. The decision updates the channel's mode, the state RAM, the window set, the counter
// events and the FFT input buffer.

module sw_acq_step
  import sw_pkg::*;
  import sw_acq_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels),
    localparam int unsigned PairAddrWidth = ChannelIndexWidth + BinWidth - 1,
    localparam int unsigned RequestWidth = ChannelIndexWidth + AcqRangeWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Step entry
    input logic                                entry_valid_i,
    input step_kind_e                          entry_kind_i,
    input logic        [ChannelIndexWidth-1:0] entry_channel_i,
    input sample_t                             entry_sample_i,
    input logic        [       CountWidth-1:0] entry_count_i,
    input logic                                entry_pass_i,
    input logic signed [        FreqWidth-1:0] entry_freq_i,

    // Channel table and configuration
    input mode_e                      mode_i           [NumChannels],
    input logic  [   NumChannels-1:0] fresh_i,
    input logic  [   NumChannels-1:0] rearm_wait_i,
    input logic  [   NumChannels-1:0] rearm_known_i,
    input logic  [    CountWidth-1:0] rearm_at_i       [NumChannels],
    input logic  [   NumChannels-1:0] disable_request_i,
    input logic  [   NumChannels-1:0] overflow_i,
    input logic  [ThresholdWidth-1:0] threshold_i      [NumChannels],
    input logic  [  SymRateWidth-1:0] sym_rate_i       [NumChannels],
    input logic  [               1:0] uw_select_i      [NumChannels],
    input logic  [ AcqRangeWidth-1:0] acq_range_i      [NumChannels],

    // Active window of the step's channel, a cycle after the request
    output logic                         window_read_o,
    output logic [ChannelIndexWidth-1:0] window_read_channel_o,
    input  logic                         window_view_valid_i,
    input  logic                         window_view_free_run_i,
    input  logic [       CountWidth-1:0] window_view_open_at_i,
    input  logic [       CountWidth-1:0] window_view_close_at_i,
    input  logic [   WindowTagWidth-1:0] window_view_tag_i,
    input  logic [      NumChannels-1:0] window_seen_i,
    input  logic [      NumChannels-1:0] window_changed_i,
    input  logic [      NumChannels-1:0] chained_i,

    // Decided step
    output logic                         step_valid_o,
    output logic [ChannelIndexWidth-1:0] step_channel_o,
    output logic                         step_wait_o,
    output logic                         step_unwait_o,
    output logic                         step_seen_o,
    output logic                         step_chained_o,

    // Registered outcomes
    output logic                                update_valid_o,
    output logic        [ChannelIndexWidth-1:0] update_channel_o,
    output mode_e                               update_mode_o,
    output logic                                update_flush_o,
    output acq_result_t                         update_result_o,
    output logic                                pop_valid_o,
    output logic        [ChannelIndexWidth-1:0] pop_channel_o,
    output logic        [   WindowTagWidth-1:0] pop_tag_o,
    output logic                                pop_discarded_o,
    output logic                                outcome_push_o,
    output event_e                              outcome_kind_o,
    output logic                                discard_push_o,
    output logic        [ChannelIndexWidth-1:0] event_channel_o,
    output logic                                buffer_write_o,
    output logic        [    PairAddrWidth-1:0] buffer_write_address_o,
    output fft_pair_t                           buffer_wdata_o,
    output logic                                fft_push_o,
    output logic        [     RequestWidth-1:0] fft_push_data_o
);

  localparam int unsigned HalfCountWidth = CountWidth / 2;
  localparam int unsigned LastOffset = AcquireSamples - 1;
  localparam int unsigned Stages = 8;

  // Channel inputs and configuration seen by a step
  typedef struct packed {
    mode_e mode;
    logic fresh;
    logic rearm_wait;
    logic rearm_known;
    logic [CountWidth-1:0] rearm_at;
    logic disable_request;
    logic overflow;
    logic [ThresholdWidth-1:0] threshold;
    logic window_valid;
    logic [WindowTagWidth-1:0] window_tag;
    logic window_free_run;
    logic [CountWidth-1:0] open_at;
    logic [CountWidth-1:0] close_at;
    logic [SymRateWidth-1:0] sym_rate;
    logic [1:0] uw_select;
    logic [AcqRangeWidth-1:0] acq_range;
  } view_t;

  // One step, filled in as it moves down the pipeline
  typedef struct packed {
    step_kind_e kind;
    logic [ChannelIndexWidth-1:0] channel;
    sample_t sample;
    logic [CountWidth-1:0] count;
    logic count_carry;
    logic result_pass;
    logic signed [FreqWidth-1:0] result_freq;
    view_t view;
    logic [PowerWidth-1:0] power;
    channel_state_t state;
    logic [GroupSumWidth-1:0] group_sum;
    fft_input_t decimated;
    logic rearm_borrow;
    logic rearm_reached;
    logic held;
    logic rearmed;
    logic signed [LongWidth:0] long_step;
    logic [HalfCountWidth-1:0] open_low;
    logic open_borrow;
    logic [HalfCountWidth-1:0] close_low;
    logic close_borrow;
    logic [LongWidth-1:0] long_next;
    logic at_or_after_open;
    logic before_close;
    logic close_reached;
    logic long_above;
  } step_t;

  logic signed [LongWidth:0] scaled_group;
  logic signed [LongWidth:0] long_before;
  logic signed [LongWidth:0] long_current;
  logic [HalfCountWidth:0] open_difference;
  logic [HalfCountWidth:0] close_difference;
  // Each field of a step is used only at some stages
  /* verilator lint_off UNUSEDSIGNAL */
  step_t current;
  /* verilator lint_on UNUSEDSIGNAL */
  channel_state_t next_state;
  logic active;
  logic group_end;
  logic rearm_here;
  logic in_window;
  logic chained;
  logic unknown_return;
  logic upkeep;
  logic seen_now;
  logic state_write;
  logic [ChannelIndexWidth-1:0] state_write_channel;
  channel_state_t state_wdata;

  logic decide_state_write;
  logic decide_update;
  mode_e decide_mode;
  logic decide_flush;
  logic decide_detect;
  logic decide_peak_fail;
  logic decide_pop;
  logic decide_discarded;
  logic decide_seen;
  logic decide_buffer_write;
  logic decide_request;
  logic decide_wait;
  logic decide_unwait;
  logic decide_chained;

  logic [Stages-1:0] stage_valid;
  step_t stage[Stages];
  step_t entry;
  logic signed [2*SampleWidth-1:0] square_i;
  logic signed [2*SampleWidth-1:0] square_q;
  channel_state_t state_rdata;
  channel_state_t state_read;
  logic [HalfCountWidth:0] rearm_difference;

  // Detector state as a new search leaves it
  function automatic channel_state_t restart(channel_state_t previous, logic held);
    channel_state_t cleared;
    cleared = previous;
    cleared.group_position = '0;
    cleared.held = held;
    cleared.pending = 1'b0;
    cleared.group_sum = '0;
    cleared.long_average = '0;
    cleared.offset = '0;
    cleared.decimated = '0;
    return cleared;
  endfunction

  // After dropped samples the groups start again at the next sample to arrive, and a group cut
  // short by the drop is forgotten. The long average, the pending flag and a hold-off to a known
  // sample carry over.
  function automatic channel_state_t drop(channel_state_t previous);
    channel_state_t kept;
    kept = previous;
    kept.group_position = '0;
    kept.group_sum = '0;
    return kept;
  endfunction

  // A channel held off after a burst of known length restarts its detector at the step of the
  // sample at rearm_at, as a normal end of burst just before that sample would
  assign rearm_difference = {1'b0, stage[2].count[CountWidth-1:HalfCountWidth]}
      - {1'b0, stage[2].view.rearm_at[CountWidth-1:HalfCountWidth]}
      - (HalfCountWidth + 1)'(stage[2].rearm_borrow);
  assign rearm_here = (stage[3].kind == StepSample) && (stage[3].view.mode == ModeSearch)
      && state_rdata.held && stage[3].rearm_reached;
  assign state_read = rearm_here ? restart(state_rdata, 1'b0) : state_rdata;

  always_comb begin
    entry = '0;
    entry.kind = entry_kind_i;
    entry.channel = entry_channel_i;
    if (entry_kind_i == StepSample) begin
      entry.sample = entry_sample_i;
      entry.count  = entry_count_i;
    end else begin
      entry.result_pass = entry_pass_i;
      entry.result_freq = entry_freq_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Stages-2:0], entry_valid_i};
    end
  end

  sw_multiplier #(
      .AWidth(SampleWidth),
      .BWidth(SampleWidth)
  ) u_square_i (
      .clk_i    (clk_i),
      .a_i      (stage[0].sample.i),
      .b_i      (stage[0].sample.i),
      .product_o(square_i)
  );

  sw_multiplier #(
      .AWidth(SampleWidth),
      .BWidth(SampleWidth)
  ) u_square_q (
      .clk_i    (clk_i),
      .a_i      (stage[0].sample.q),
      .b_i      (stage[0].sample.q),
      .product_o(square_q)
  );

  sw_ram_1r1w #(
      .Depth(NumChannels),
      .Width(ChannelStateBits)
  ) u_state (
      .clk_i          (clk_i),
      .read_i         (stage_valid[2]),
      .read_address_i (stage[2].channel),
      .rdata_o        (state_rdata),
      .write_i        (state_write),
      .write_address_i(state_write_channel),
      .wdata_i        (state_wdata)
  );

  always_ff @(posedge clk_i) begin
    stage[0] <= entry;

    // Channel view
    stage[1] <= stage[0];
    stage[1].view.mode <= mode_i[stage[0].channel];
    stage[1].view.fresh <= fresh_i[stage[0].channel];
    stage[1].view.rearm_wait <= rearm_wait_i[stage[0].channel];
    stage[1].view.rearm_known <= rearm_known_i[stage[0].channel];
    stage[1].view.rearm_at <= rearm_at_i[stage[0].channel];
    stage[1].view.disable_request <= disable_request_i[stage[0].channel];
    stage[1].view.overflow <= overflow_i[stage[0].channel];
    stage[1].view.threshold <= threshold_i[stage[0].channel];
    stage[1].view.sym_rate <= sym_rate_i[stage[0].channel];
    stage[1].view.uw_select <= uw_select_i[stage[0].channel];
    stage[1].view.acq_range <= acq_range_i[stage[0].channel];

    // The window view arrives from the window RAM one cycle after the request at stage 0
    stage[2] <= stage[1];
    stage[2].view.window_valid <= window_view_valid_i;
    stage[2].view.window_tag <= window_view_tag_i;
    stage[2].view.window_free_run <= window_view_free_run_i;
    stage[2].view.open_at <= window_view_open_at_i;
    stage[2].view.close_at <= window_view_close_at_i;
    stage[2].rearm_borrow <= stage[1].count[HalfCountWidth-1:0]
        < stage[1].view.rearm_at[HalfCountWidth-1:0];

    // Sample power
    stage[3] <= stage[2];
    stage[3].power <= PowerWidth'(square_i) + PowerWidth'(square_q);
    stage[3].rearm_reached <= !rearm_difference[HalfCountWidth];

    // Channel state, group sum and decimator sum, from a cleared state where a hold-off to a
    // known sample ends
    stage[4] <= stage[3];
    stage[4].state <= state_read;
    stage[4].held <= state_rdata.held;
    stage[4].rearmed <= rearm_here;
    stage[4].group_sum <= state_read.group_sum + GroupSumWidth'(stage[3].power);
    stage[4].decimated.i <= state_read.decimated.i + FftInWidth'(stage[3].sample.i);
    stage[4].decimated.q <= state_read.decimated.q + FftInWidth'(stage[3].sample.q);
    if (stage[3].kind == StepResult) begin
      {stage[4].count_carry, stage[4].count[HalfCountWidth-1:0]} <=
          {1'b0, state_rdata.detect_count[HalfCountWidth-1:0]} + (HalfCountWidth + 1)'(LastOffset);
      stage[4].count[CountWidth-1:HalfCountWidth] <=
          state_rdata.detect_count[CountWidth-1:HalfCountWidth];
    end else begin
      stage[4].count_carry <= 1'b0;
    end

    // Long average, and the upper half of the sample number
    stage[5] <= stage[4];
    stage[5].count[CountWidth-1:HalfCountWidth] <=
        stage[4].count[CountWidth-1:HalfCountWidth] + HalfCountWidth'(stage[4].count_carry);
    stage[5].long_step <= scaled_group - long_before;

    // Lower halves of the window compares
    stage[6] <= stage[5];
    {stage[6].open_borrow, stage[6].open_low} <=
        {1'b0, stage[5].count[HalfCountWidth-1:0]} - {1'b0, stage[5].view.open_at[HalfCountWidth-1:0]};
    {stage[6].close_borrow, stage[6].close_low} <=
        {1'b0, stage[5].count[HalfCountWidth-1:0]} - {1'b0, stage[5].view.close_at[HalfCountWidth-1:0]};
    stage[6].long_next <= LongWidth'(long_current + (stage[5].long_step >>> EnergyLongShift));

    // Upper halves and the threshold compares
    stage[7] <= stage[6];
    stage[7].at_or_after_open <= !open_difference[HalfCountWidth];
    stage[7].before_close <= close_difference[HalfCountWidth];
    stage[7].close_reached <= !close_difference[HalfCountWidth]
        || ((close_difference == '1) && (stage[6].close_low == '1));
    stage[7].long_above <= stage[6].long_next >= (LongWidth'(stage[6].view.threshold) << LongFracWidth);
  end

  // Long average in signed form
  assign scaled_group = {1'b0, stage[4].group_sum, 4'b0000};
  assign long_before = {1'b0, stage[4].state.long_average};
  assign long_current = {1'b0, stage[5].state.long_average};

  // Sample number minus open_at and close_at, upper halves
  assign open_difference = {1'b0, stage[6].count[CountWidth-1:HalfCountWidth]}
      - {1'b0, stage[6].view.open_at[CountWidth-1:HalfCountWidth]}
      - (HalfCountWidth + 1)'(stage[6].open_borrow);
  assign close_difference = {1'b0, stage[6].count[CountWidth-1:HalfCountWidth]}
      - {1'b0, stage[6].view.close_at[CountWidth-1:HalfCountWidth]}
      - (HalfCountWidth + 1)'(stage[6].close_borrow);

  // Decision on the step

  assign current = stage[7];
  assign active = stage_valid[7]
      && ((current.view.mode == ModeSearch) || (current.view.mode == ModeAcquire));
  assign group_end = (current.state.group_position == 2'd3);
  assign in_window = current.view.window_valid
      && (current.view.window_free_run || (current.at_or_after_open && current.before_close));
  assign seen_now = window_seen_i[current.channel] || current.view.window_free_run
      || current.before_close;

  // A link at the first sample searched after a failed link belongs to the failed link's window,
  // even if that window has closed since
  assign chained = chained_i[current.channel];
  assign unknown_return = current.view.rearm_wait && !current.view.rearm_known;

  always_comb begin
    next_state = current.state;
    decide_state_write = 1'b0;
    decide_update = 1'b0;
    decide_mode = ModeSearch;
    decide_flush = 1'b0;
    decide_detect = 1'b0;
    decide_peak_fail = 1'b0;
    decide_buffer_write = 1'b0;
    decide_request = 1'b0;
    decide_wait = 1'b0;
    decide_chained = chained;
    upkeep = 1'b0;

    decide_unwait = stage_valid[Stages-1] && (current.kind == StepResult);

    if (active && current.kind == StepResult) begin
      decide_update = 1'b1;
      if (current.view.disable_request) begin
        decide_mode = ModeIdle;
        decide_chained = 1'b0;
      end else if (current.view.overflow) begin
        decide_flush = 1'b1;
        next_state = drop(current.state);
        decide_state_write = 1'b1;
        decide_chained = 1'b0;
      end else if (current.result_pass) begin
        decide_mode = ModeTrack;
      end else begin
        decide_peak_fail = 1'b1;
        upkeep = 1'b1;
      end
    end else if (active && current.view.disable_request) begin
      decide_update  = 1'b1;
      decide_mode    = ModeIdle;
      decide_chained = 1'b0;
    end else if (active && current.view.overflow) begin
      decide_update = 1'b1;
      decide_flush = 1'b1;
      next_state = drop(current.state);
      decide_state_write = 1'b1;
      decide_chained = chained && (current.view.mode == ModeSearch);
    end else if (active && current.view.fresh) begin
      // A burst of unknown length leaves the detector as its own FFT window left it
      decide_update = 1'b1;
      if (unknown_return) begin
        decide_chained = chained;
      end else begin
        next_state = restart(current.state, current.view.rearm_wait);
        decide_state_write = 1'b1;
        decide_chained = 1'b0;
      end
    end else if (active && current.kind == StepSample) begin
      decide_state_write = 1'b1;

      // Energy detector
      next_state.group_position = current.state.group_position + 1'b1;
      next_state.pending = 1'b0;
      if (group_end) begin
        next_state.group_sum = '0;
        next_state.long_average = current.long_next;
        next_state.pending = !current.state.held && current.long_above;
      end else begin
        next_state.group_sum = current.group_sum;
      end

      if (current.view.mode == ModeSearch) begin
        upkeep = 1'b1;

        // Detection at the first sample after a group
        decide_chained = 1'b0;
        if (current.state.pending && (in_window || chained)) begin
          decide_detect = 1'b1;
          decide_chained = 1'b1;
          decide_update = 1'b1;
          decide_mode = ModeAcquire;
          next_state.detect_count = current.count;
          next_state.sym_rate = current.view.sym_rate;
          next_state.uw_select = current.view.uw_select;
          next_state.acq_range = current.view.acq_range;
          next_state.offset = OffsetWidth'(1);
          next_state.decimated = '0;
        end
      end else begin
        // Decimation after the skipped samples
        next_state.offset = current.state.offset + 1'b1;
        if (current.state.offset >= OffsetWidth'(SkipSamples)) begin
          if (current.state.offset[1:0] == 2'd3) begin
            decide_buffer_write  = current.state.offset[2];
            next_state.decimated = '0;
            next_state.even_bin  = current.decimated;
          end else begin
            next_state.decimated = current.decimated;
          end
        end
        if (current.state.offset == OffsetWidth'(LastOffset)) begin
          decide_request = 1'b1;
          decide_wait = 1'b1;
        end
      end
    end
  end

  // Window upkeep, skipped if the window set changed while the step was in flight
  always_comb begin
    decide_pop = 1'b0;
    decide_discarded = 1'b0;
    decide_seen = window_seen_i[current.channel];
    if (upkeep && current.view.window_valid && !window_changed_i[current.channel]) begin
      decide_seen = seen_now;
      if (!current.view.window_free_run && current.close_reached) begin
        decide_pop = 1'b1;
        decide_discarded = !seen_now;
        decide_seen = 1'b0;
      end
    end
  end

  // Outputs of the decision
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      update_valid_o <= 1'b0;
      pop_valid_o <= 1'b0;
      outcome_push_o <= 1'b0;
      discard_push_o <= 1'b0;
      state_write <= 1'b0;
      buffer_write_o <= 1'b0;
      fft_push_o <= 1'b0;
    end else begin
      update_valid_o <= decide_update;
      pop_valid_o <= decide_pop;
      outcome_push_o <= decide_detect || decide_peak_fail;
      discard_push_o <= decide_pop && decide_discarded;
      state_write <= decide_state_write;
      buffer_write_o <= decide_buffer_write;
      fft_push_o <= decide_request;
    end
  end

  always_ff @(posedge clk_i) begin
    update_channel_o <= current.channel;
    update_mode_o <= decide_mode;
    update_flush_o <= decide_flush;
    update_result_o.coarse_freq <= current.result_freq;
    update_result_o.detect_count <= current.state.detect_count;
    update_result_o.uw_select <= current.state.uw_select;
    update_result_o.sym_rate <= current.state.sym_rate;
    pop_channel_o <= current.channel;
    pop_tag_o <= current.view.window_tag;
    pop_discarded_o <= decide_discarded;
    outcome_kind_o <= decide_detect ? EventDetect : EventPeakFail;
    event_channel_o <= current.channel;
    state_write_channel <= current.channel;
    state_wdata <= next_state;
    buffer_write_address_o <= {
      current.channel,
      (BinWidth - 1)'(current.state.offset[OffsetWidth-1:3] - (SkipSamples / SamplesPerSymbol / 2))
    };
    buffer_wdata_o.odd <= current.decimated;
    buffer_wdata_o.even <= current.state.even_bin;
    fft_push_data_o <= {current.channel, current.state.acq_range};
  end

  assign step_valid_o = stage_valid[Stages-1];
  assign step_channel_o = current.channel;
  assign step_wait_o = decide_wait;
  assign step_unwait_o = decide_unwait;
  assign step_seen_o = decide_seen;
  assign step_chained_o = decide_chained;
  assign window_read_o = stage_valid[0];
  assign window_read_channel_o = stage[0].channel;

endmodule
