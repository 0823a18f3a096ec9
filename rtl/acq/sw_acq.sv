// Acquisition unit. Channels in search and acquire mode are stepped one sample at a time from
// their cursors through a shared pipeline, with at most one step per channel in flight, so each
// channel's detector, window and decimator state can live in a small RAM. A detection starts
// the 4:1 decimation into the FFT input buffer, and the shared spectrum engine returns the
// peak result that moves the channel to track or back to search.

module sw_acq #(
    parameter int unsigned NumChannels = 32
) (
    input logic clk_i,
    input logic rst_ni,
    sw_cfg_if.acq cfg,
    sw_acq_if.acq acq,
    sw_event_if.source events
);

  import sw_pkg::*;
  import sw_acq_pkg::*;

  localparam int unsigned ChannelIndexWidth = $clog2(NumChannels);
  localparam int unsigned BufferAddrWidth = ChannelIndexWidth + BinWidth;
  localparam int unsigned PairAddrWidth = BufferAddrWidth - 1;
  localparam int unsigned HalfCountWidth = CountWidth / 2;
  localparam int unsigned LastOffset = AcquireSamples - 1;
  localparam int unsigned Stages = 8;
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned EventDepth = 4;
  localparam int unsigned RequestWidth = ChannelIndexWidth + AcqRangeWidth;
  localparam int unsigned ResultWidth = ChannelIndexWidth + 1 + FreqWidth;

  typedef enum logic [1:0] {
    StepSample,
    StepControl,
    StepResult
  } step_kind_e;

  // Channel inputs and configuration seen by a step
  typedef struct packed {
    mode_e mode;
    logic fresh;
    logic rearm_wait;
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
    logic [ShortSumWidth-1:0] recent_pair;
    logic [ShortSumWidth-1:0] older_pair;
    logic signed [LongWidth:0] long_step;
    logic [HalfCountWidth-1:0] open_low;
    logic open_borrow;
    logic [HalfCountWidth-1:0] close_low;
    logic close_borrow;
    logic [ShortSumWidth-1:0] short_sum;
    logic [LongWidth-1:0] long_next;
    logic at_or_after_open;
    logic before_close;
    logic close_reached;
    logic long_above;
    logic short_below_half;
  } step_t;

  // Queue states that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic result_fifo_ready;
  logic [$clog2(ResultDepth+1)-1:0] result_count;
  logic outcome_fifo_ready;
  logic discard_fifo_ready;
  logic [$clog2(EventDepth+1)-1:0] outcome_count;
  logic [$clog2(EventDepth+1)-1:0] discard_count;
  logic fft_fifo_ready;
  logic [$clog2(NumChannels+1)-1:0] fft_request_count;
  logic spectrum_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Scheduler
  logic [NumChannels-1:0] busy;
  logic [NumChannels-1:0] waiting;
  logic [NumChannels-1:0] window_valid;
  logic [NumChannels-1:0] window_new;
  logic [NumChannels-1:0] window_seen;
  logic [NumChannels-1:0] window_changed;
  logic [NumChannels-1:0] searching;
  logic [NumChannels-1:0] control_needed;
  logic [NumChannels-1:0] eligible;
  logic [NumChannels-1:0] eligible_upper;
  logic [ChannelIndexWidth-1:0] round_robin;
  logic [ChannelIndexWidth-1:0] pick;
  logic pick_valid;

  logic request_valid;
  step_kind_e request_kind;
  logic [ChannelIndexWidth-1:0] request_channel;
  logic request_pass;
  logic signed [FreqWidth-1:0] request_freq;
  logic request_enters;
  logic request_load;

  logic result_valid;
  logic result_ready;
  logic [ChannelIndexWidth-1:0] result_channel;
  logic result_pass;
  logic signed [FreqWidth-1:0] result_freq;
  logic queued_result_valid;
  logic [ResultWidth-1:0] queued_result;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      window_valid[channel] = cfg.window_valid[channel];
      window_new[channel] = cfg.window_new[channel];
      searching[channel] = (acq.mode[channel] == ModeSearch) || (acq.mode[channel] == ModeAcquire);
      control_needed[channel] = acq.disable_request[channel] || acq.overflow[channel]
          || acq.fresh[channel];
      eligible[channel] = !busy[channel] && !waiting[channel] && searching[channel]
          && (control_needed[channel] || acq.sample_ready[channel]);
      eligible_upper[channel] = eligible[channel] && (channel >= int'(round_robin));
    end
  end

  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int channel = NumChannels - 1; channel >= 0; channel--) begin
      if (eligible[channel]) begin
        pick = ChannelIndexWidth'(channel);
        pick_valid = 1'b1;
      end
    end
    for (int channel = NumChannels - 1; channel >= 0; channel--) begin
      if (eligible_upper[channel]) begin
        pick = ChannelIndexWidth'(channel);
      end
    end
  end

  // Request register, a pull or a step without a sample
  assign acq.pull_valid = request_valid && (request_kind == StepSample);
  assign acq.pull_channel = request_channel;
  assign request_enters = request_valid && (request_kind != StepSample) && !acq.sample_valid;
  assign request_load = !request_valid && (queued_result_valid || pick_valid);
  assign result_ready = !request_valid && queued_result_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_valid <= 1'b0;
      round_robin   <= '0;
    end else begin
      if (request_load) begin
        request_valid <= 1'b1;
      end else if (acq.pull_valid && acq.pull_ready) begin
        request_valid <= 1'b0;
      end else if (request_enters) begin
        request_valid <= 1'b0;
      end
      if (request_load && !queued_result_valid) begin
        round_robin <= (pick == ChannelIndexWidth'(NumChannels - 1)) ? '0 : pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_load) begin
      if (queued_result_valid) begin
        request_kind    <= StepResult;
        request_channel <= queued_result[ResultWidth-1-:ChannelIndexWidth];
        request_pass    <= queued_result[FreqWidth];
        request_freq    <= queued_result[FreqWidth-1:0];
      end else begin
        request_kind    <= control_needed[pick] ? StepControl : StepSample;
        request_channel <= pick;
        request_pass    <= 1'b0;
        request_freq    <= '0;
      end
    end
  end

  sw_fifo #(
      .Width(ResultWidth),
      .Depth(ResultDepth)
  ) u_results (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (result_valid),
      .in_ready_o (result_fifo_ready),
      .in_data_i  ({result_channel, result_pass, result_freq}),
      .out_valid_o(queued_result_valid),
      .out_ready_i(result_ready),
      .out_data_o (queued_result),
      .count_o    (result_count)
  );

  // Step pipeline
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
  logic holdoff_ends;
  logic in_window;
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

  logic [Stages-1:0] stage_valid;
  step_t stage[Stages];
  step_t entry;
  logic entry_valid;
  logic signed [2*SampleWidth-1:0] square_i;
  logic signed [2*SampleWidth-1:0] square_q;
  channel_state_t state_rdata;

  always_comb begin
    entry = '0;
    entry_valid = 1'b0;
    if (acq.sample_valid) begin
      entry_valid = 1'b1;
      entry.kind = StepSample;
      entry.channel = acq.sample_channel;
      entry.sample = acq.sample;
      entry.count = acq.sample_count;
    end else if (request_enters) begin
      entry_valid = 1'b1;
      entry.kind = request_kind;
      entry.channel = request_channel;
      entry.result_pass = request_pass;
      entry.result_freq = request_freq;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Stages-2:0], entry_valid};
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
    stage[1].view.mode <= acq.mode[stage[0].channel];
    stage[1].view.fresh <= acq.fresh[stage[0].channel];
    stage[1].view.rearm_wait <= acq.rearm_wait[stage[0].channel];
    stage[1].view.disable_request <= acq.disable_request[stage[0].channel];
    stage[1].view.overflow <= acq.overflow[stage[0].channel];
    stage[1].view.threshold <= cfg.threshold[stage[0].channel];
    stage[1].view.sym_rate <= cfg.sym_rate[stage[0].channel];
    stage[1].view.uw_select <= cfg.uw_select[stage[0].channel];
    stage[1].view.acq_range <= cfg.acq_range[stage[0].channel];

    // The window view arrives from the window RAM one cycle after the request at stage 0
    stage[2] <= stage[1];
    stage[2].view.window_valid <= cfg.window_view.valid;
    stage[2].view.window_tag <= cfg.window_view_tag;
    stage[2].view.window_free_run <= cfg.window_view.free_run;
    stage[2].view.open_at <= cfg.window_view.open_at;
    stage[2].view.close_at <= cfg.window_view.close_at;

    // Sample power
    stage[3] <= stage[2];
    stage[3].power <= PowerWidth'(square_i) + PowerWidth'(square_q);

    // Channel state, group sum and decimator sum
    stage[4] <= stage[3];
    stage[4].state <= state_rdata;
    stage[4].group_sum <= state_rdata.group_sum + GroupSumWidth'(stage[3].power);
    stage[4].decimated.i <= state_rdata.decimated.i + FftInWidth'(stage[3].sample.i);
    stage[4].decimated.q <= state_rdata.decimated.q + FftInWidth'(stage[3].sample.q);
    if (stage[3].kind == StepResult) begin
      {stage[4].count_carry, stage[4].count[HalfCountWidth-1:0]} <=
          {1'b0, state_rdata.detect_count[HalfCountWidth-1:0]} + (HalfCountWidth + 1)'(LastOffset);
      stage[4].count[CountWidth-1:HalfCountWidth] <=
          state_rdata.detect_count[CountWidth-1:HalfCountWidth];
    end else begin
      stage[4].count_carry <= 1'b0;
    end

    // Averages, and the upper half of the sample number
    stage[5] <= stage[4];
    stage[5].count[CountWidth-1:HalfCountWidth] <=
        stage[4].count[CountWidth-1:HalfCountWidth] + HalfCountWidth'(stage[4].count_carry);
    stage[5].recent_pair <= ShortSumWidth'(stage[4].state.history_0)
        + ShortSumWidth'(stage[4].state.history_1);
    stage[5].older_pair <= ShortSumWidth'(stage[4].state.history_2)
        + ShortSumWidth'(stage[4].group_sum);
    stage[5].long_step <= scaled_group - long_before;

    // Lower halves of the window compares
    stage[6] <= stage[5];
    {stage[6].open_borrow, stage[6].open_low} <=
        {1'b0, stage[5].count[HalfCountWidth-1:0]} - {1'b0, stage[5].view.open_at[HalfCountWidth-1:0]};
    {stage[6].close_borrow, stage[6].close_low} <=
        {1'b0, stage[5].count[HalfCountWidth-1:0]} - {1'b0, stage[5].view.close_at[HalfCountWidth-1:0]};
    stage[6].short_sum <= stage[5].recent_pair + stage[5].older_pair;
    stage[6].long_next <= LongWidth'(long_current + (stage[5].long_step >>> EnergyLongShift));

    // Upper halves and the threshold compares
    stage[7] <= stage[6];
    stage[7].at_or_after_open <= !open_difference[HalfCountWidth];
    stage[7].before_close <= close_difference[HalfCountWidth];
    stage[7].close_reached <= !close_difference[HalfCountWidth]
        || ((close_difference == '1) && (stage[6].close_low == '1));
    stage[7].long_above <= stage[6].long_next >= (LongWidth'(stage[6].view.threshold) << LongFracWidth);
    // The hold-off compares with half the threshold, because a payload stretch with both rails
    // alternating carries half the preamble power and would end it inside the burst
    stage[7].short_below_half <= stage[6].short_sum
        < (ShortSumWidth'(stage[6].view.threshold >> 1) << (2 + EnergyShortShift));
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
  function automatic channel_state_t restart(channel_state_t previous, logic armed);
    channel_state_t cleared;
    cleared = previous;
    cleared.group_position = '0;
    cleared.group_count = '0;
    cleared.armed = armed;
    cleared.pending = 1'b0;
    cleared.group_sum = '0;
    cleared.history_0 = '0;
    cleared.history_1 = '0;
    cleared.history_2 = '0;
    cleared.long_average = '0;
    cleared.offset = '0;
    cleared.decimated = '0;
    return cleared;
  endfunction

  assign current = stage[7];
  assign active = stage_valid[7]
      && ((current.view.mode == ModeSearch) || (current.view.mode == ModeAcquire));
  assign group_end = (current.state.group_position == 2'd3);
  assign holdoff_ends = !current.state.armed && (current.view.mode == ModeSearch)
      && (current.state.group_count >= GroupCountWidth'(HoldOffGroups - 1))
      && current.short_below_half;
  assign in_window = current.view.window_valid
      && (current.view.window_free_run || (current.at_or_after_open && current.before_close));
  assign seen_now = window_seen[current.channel] || current.view.window_free_run
      || current.before_close;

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
    upkeep = 1'b0;

    decide_unwait = stage_valid[Stages-1] && (current.kind == StepResult);

    if (active && current.kind == StepResult) begin
      decide_update = 1'b1;
      if (current.view.disable_request) begin
        decide_mode = ModeIdle;
      end else if (current.view.overflow) begin
        decide_flush = 1'b1;
        next_state = restart(current.state, 1'b0);
        decide_state_write = 1'b1;
      end else if (current.result_pass) begin
        decide_mode = ModeTrack;
      end else begin
        decide_peak_fail = 1'b1;
        upkeep = 1'b1;
      end
    end else if (active && current.view.disable_request) begin
      decide_update = 1'b1;
      decide_mode   = ModeIdle;
    end else if (active && current.view.overflow) begin
      decide_update = 1'b1;
      decide_flush = 1'b1;
      next_state = restart(current.state, 1'b0);
      decide_state_write = 1'b1;
    end else if (active && current.view.fresh) begin
      decide_update = 1'b1;
      next_state = restart(current.state, !current.view.rearm_wait);
      decide_state_write = 1'b1;
    end else if (active && current.kind == StepSample) begin
      decide_state_write = 1'b1;

      // Energy detector
      next_state.group_position = current.state.group_position + 1'b1;
      next_state.pending = 1'b0;
      if (group_end) begin
        next_state.group_sum = '0;
        next_state.history_0 = current.group_sum;
        next_state.history_1 = current.state.history_0;
        next_state.history_2 = current.state.history_1;
        next_state.long_average = current.long_next;
        next_state.pending = current.state.armed && current.long_above;
        if (current.state.group_count != GroupCountWidth'(HoldOffGroups)) begin
          next_state.group_count = current.state.group_count + 1'b1;
        end
        if (holdoff_ends) begin
          next_state.armed = 1'b1;
          next_state.long_average = '0;
        end
      end else begin
        next_state.group_sum = current.group_sum;
      end

      if (current.view.mode == ModeSearch) begin
        upkeep = 1'b1;

        // Detection at the first sample after a group
        if (current.state.pending && in_window) begin
          decide_detect = 1'b1;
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
    decide_seen = window_seen[current.channel];
    if (upkeep && current.view.window_valid && !window_changed[current.channel]) begin
      decide_seen = seen_now;
      if (!current.view.window_free_run && current.close_reached) begin
        decide_pop = 1'b1;
        decide_discarded = !seen_now;
        decide_seen = 1'b0;
      end
    end
  end

  // Outputs of the decision
  logic update_valid;
  logic [ChannelIndexWidth-1:0] update_channel;
  mode_e update_mode;
  logic update_flush;
  acq_result_t update_result;
  logic pop_valid;
  logic [ChannelIndexWidth-1:0] pop_channel;
  logic [WindowTagWidth-1:0] pop_tag;
  logic pop_discarded;
  logic outcome_push;
  event_e outcome_kind;
  logic discard_push;
  logic [ChannelIndexWidth-1:0] event_channel;
  logic buffer_write;
  logic [PairAddrWidth-1:0] buffer_write_address;
  fft_pair_t buffer_wdata;
  logic fft_push;
  logic [RequestWidth-1:0] fft_push_data;
  logic [SettleCycles:0] release_valid;
  logic [ChannelIndexWidth-1:0] release_channel[SettleCycles+1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      update_valid  <= 1'b0;
      pop_valid     <= 1'b0;
      outcome_push  <= 1'b0;
      discard_push  <= 1'b0;
      state_write   <= 1'b0;
      buffer_write  <= 1'b0;
      fft_push      <= 1'b0;
      release_valid <= '0;
    end else begin
      update_valid  <= decide_update;
      pop_valid     <= decide_pop;
      outcome_push  <= decide_detect || decide_peak_fail;
      discard_push  <= decide_pop && decide_discarded;
      state_write   <= decide_state_write;
      buffer_write  <= decide_buffer_write;
      fft_push      <= decide_request;
      release_valid <= {release_valid[SettleCycles-1:0], stage_valid[Stages-1]};
    end
  end

  always_ff @(posedge clk_i) begin
    update_channel <= current.channel;
    update_mode <= decide_mode;
    update_flush <= decide_flush;
    update_result.coarse_freq <= current.result_freq;
    update_result.detect_count <= current.state.detect_count;
    update_result.uw_select <= current.state.uw_select;
    update_result.sym_rate <= current.state.sym_rate;
    pop_channel <= current.channel;
    pop_tag <= current.view.window_tag;
    pop_discarded <= decide_discarded;
    outcome_kind <= decide_detect ? EventDetect : EventPeakFail;
    event_channel <= current.channel;
    state_write_channel <= current.channel;
    state_wdata <= next_state;
    buffer_write_address <= {
      current.channel,
      (BinWidth - 1)'(current.state.offset[OffsetWidth-1:3] - (SkipSamples / SamplesPerSymbol / 2))
    };
    buffer_wdata.odd <= current.decimated;
    buffer_wdata.even <= current.state.even_bin;
    fft_push_data <= {current.channel, current.state.acq_range};
    release_channel[0] <= current.channel;
    for (int index = 1; index <= SettleCycles; index++) begin
      release_channel[index] <= release_channel[index-1];
    end
  end

  assign acq.update_valid = update_valid;
  assign acq.update_channel = update_channel;
  assign acq.update_mode = update_mode;
  assign acq.update_flush = update_flush;
  assign acq.update_result = update_result;
  assign cfg.window_read_channel = stage[0].channel;
  // A CANCEL in the last two cycles before the pop leaves no live window to retire
  assign cfg.window_pop = pop_valid && cfg.window_valid[pop_channel];
  assign cfg.window_pop_channel = pop_channel;
  assign cfg.window_pop_tag = pop_tag;
  assign cfg.window_pop_discarded = pop_discarded;

  // Channel flags. A channel stays busy for a few cycles after its decision so that the mode,
  // fresh and window changes it caused are visible before it is picked again.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy <= '0;
      waiting <= '0;
      window_seen <= '0;
      window_changed <= '0;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (request_load && (queued_result_valid
            ? (queued_result[ResultWidth-1-:ChannelIndexWidth] == ChannelIndexWidth'(channel))
            : (pick == ChannelIndexWidth'(channel)))) begin
          busy[channel] <= 1'b1;
        end else if (release_valid[SettleCycles]
            && (release_channel[SettleCycles] == ChannelIndexWidth'(channel))) begin
          busy[channel] <= 1'b0;
        end

        if (stage_valid[Stages-1] && (current.channel == ChannelIndexWidth'(channel))) begin
          if (decide_wait) begin
            waiting[channel] <= 1'b1;
          end else if (decide_unwait) begin
            waiting[channel] <= 1'b0;
          end
        end

        // A window put in place by a command starts unseen, even if ARM and CANCEL together kept
        // the active set live throughout
        if (window_new[channel] || !window_valid[channel]) begin
          window_seen[channel] <= 1'b0;
        end else if (stage_valid[Stages-1]
            && (current.channel == ChannelIndexWidth'(channel))) begin
          window_seen[channel] <= decide_seen;
        end

        // A step entering in the cycle of a command wins, because its view already shows the new
        // window
        if (stage_valid[0] && (stage[0].channel == ChannelIndexWidth'(channel))
            && window_valid[channel]) begin
          window_changed[channel] <= 1'b0;
        end else if (window_new[channel] || !window_valid[channel]) begin
          window_changed[channel] <= 1'b1;
        end
      end
    end
  end

  // Counter events, two queues because a failed peak can discard a window in the same step
  logic outcome_valid;
  logic outcome_ready;
  logic [ChannelIndexWidth+$bits(event_e)-1:0] outcome_head;
  logic discard_valid;
  logic discard_ready;
  logic [ChannelIndexWidth-1:0] discard_head;

  sw_fifo #(
      .Width(ChannelIndexWidth + $bits(event_e)),
      .Depth(EventDepth)
  ) u_outcomes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (outcome_push),
      .in_ready_o (outcome_fifo_ready),
      .in_data_i  ({event_channel, outcome_kind}),
      .out_valid_o(outcome_valid),
      .out_ready_i(outcome_ready),
      .out_data_o (outcome_head),
      .count_o    (outcome_count)
  );

  sw_fifo #(
      .Width(ChannelIndexWidth),
      .Depth(EventDepth)
  ) u_discards (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (discard_push),
      .in_ready_o (discard_fifo_ready),
      .in_data_i  (event_channel),
      .out_valid_o(discard_valid),
      .out_ready_i(discard_ready),
      .out_data_o (discard_head),
      .count_o    (discard_count)
  );

  assign outcome_ready = 1'b1;
  assign discard_ready = !outcome_valid;
  assign events.valid = outcome_valid || discard_valid;
  assign events.channel = outcome_valid ? outcome_head[ChannelIndexWidth+$bits(
      event_e
  )-1-:ChannelIndexWidth] : discard_head;
  assign events.kind = outcome_valid ? event_e'(outcome_head[$bits(
      event_e
  )-1:0]) : EventWindowDiscard;

  // FFT requests, at most one per channel
  logic fft_request_valid;
  logic fft_request_ready;
  logic [RequestWidth-1:0] fft_request;
  logic buffer_read;
  logic [BufferAddrWidth-1:0] buffer_read_address;
  fft_input_t buffer_rdata;
  logic pair_read;
  fft_pair_t pair_rdata;
  logic odd_phase;
  fft_input_t odd_held;

  sw_fifo #(
      .Width(RequestWidth),
      .Depth(NumChannels)
  ) u_fft_requests (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fft_push),
      .in_ready_o (fft_fifo_ready),
      .in_data_i  (fft_push_data),
      .out_valid_o(fft_request_valid),
      .out_ready_i(fft_request_ready),
      .out_data_o (fft_request),
      .count_o    (fft_request_count)
  );

  // FFT input buffer, one word per pair of bins
  assign pair_read = buffer_read && !buffer_read_address[0];

  sw_ram_1r1w #(
      .Depth(NumChannels * FftPoints / 2),
      .Width(FftPairBits)
  ) u_fft_buffer (
      .clk_i          (clk_i),
      .read_i         (pair_read),
      .read_address_i (buffer_read_address[BufferAddrWidth-1:1]),
      .rdata_o        (pair_rdata),
      .write_i        (buffer_write),
      .write_address_i(buffer_write_address),
      .wdata_i        (buffer_wdata)
  );

  // Frames read bins in order from bin 0, so an odd bin always follows its pair's read
  always_ff @(posedge clk_i) begin
    odd_phase <= buffer_read_address[0];
    if (!odd_phase) begin
      odd_held <= pair_rdata.odd;
    end
  end

  assign buffer_rdata = odd_phase ? odd_held : pair_rdata.even;

  sw_acq_spectrum #(
      .NumChannels(NumChannels)
  ) u_spectrum (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .request_valid_i  (fft_request_valid),
      .request_ready_o  (fft_request_ready),
      .request_channel_i(fft_request[RequestWidth-1-:ChannelIndexWidth]),
      .request_range_i  (fft_request[AcqRangeWidth-1:0]),
      .buffer_read_o    (buffer_read),
      .buffer_address_o (buffer_read_address),
      .buffer_rdata_i   (buffer_rdata),
      .busy_o           (spectrum_busy),
      .result_valid_o   (result_valid),
      .result_channel_o (result_channel),
      .result_pass_o    (result_pass),
      .result_freq_o    (result_freq)
  );

endmodule
