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
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned EventDepth = 4;
  localparam int unsigned RequestWidth = ChannelIndexWidth + AcqRangeWidth;
  localparam int unsigned ResultWidth = ChannelIndexWidth + 1 + FreqWidth;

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
  logic [NumChannels-1:0] window_cancel;
  logic [NumChannels-1:0] chained;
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
      window_cancel[channel] = cfg.window_cancel[channel];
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

  // Step entry, a pulled sample or a step without one
  logic entry_valid;
  step_kind_e entry_kind;
  logic [ChannelIndexWidth-1:0] entry_channel;

  assign entry_valid = acq.sample_valid || request_enters;
  assign entry_kind = acq.sample_valid ? StepSample : request_kind;
  assign entry_channel = acq.sample_valid ? acq.sample_channel : request_channel;

  // Step pipeline and decision
  logic window_read;
  logic step_valid;
  logic [ChannelIndexWidth-1:0] step_channel;
  logic step_wait;
  logic step_unwait;
  logic step_seen;
  logic step_chained;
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

  sw_acq_step #(
      .NumChannels(NumChannels)
  ) u_step (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .entry_valid_i         (entry_valid),
      .entry_kind_i          (entry_kind),
      .entry_channel_i       (entry_channel),
      .entry_sample_i        (acq.sample),
      .entry_count_i         (acq.sample_count),
      .entry_pass_i          (request_pass),
      .entry_freq_i          (request_freq),
      .mode_i                (acq.mode),
      .fresh_i               (acq.fresh),
      .rearm_wait_i          (acq.rearm_wait),
      .rearm_known_i         (acq.rearm_known),
      .rearm_at_i            (acq.rearm_at),
      .disable_request_i     (acq.disable_request),
      .overflow_i            (acq.overflow),
      .threshold_i           (cfg.threshold),
      .sym_rate_i            (cfg.sym_rate),
      .uw_select_i           (cfg.uw_select),
      .acq_range_i           (cfg.acq_range),
      .window_read_o         (window_read),
      .window_read_channel_o (cfg.window_read_channel),
      .window_view_valid_i   (cfg.window_view.valid),
      .window_view_free_run_i(cfg.window_view.free_run),
      .window_view_open_at_i (cfg.window_view.open_at),
      .window_view_close_at_i(cfg.window_view.close_at),
      .window_view_tag_i     (cfg.window_view_tag),
      .window_seen_i         (window_seen),
      .window_changed_i      (window_changed),
      .chained_i             (chained),
      .step_valid_o          (step_valid),
      .step_channel_o        (step_channel),
      .step_wait_o           (step_wait),
      .step_unwait_o         (step_unwait),
      .step_seen_o           (step_seen),
      .step_chained_o        (step_chained),
      .update_valid_o        (update_valid),
      .update_channel_o      (update_channel),
      .update_mode_o         (update_mode),
      .update_flush_o        (update_flush),
      .update_result_o       (update_result),
      .pop_valid_o           (pop_valid),
      .pop_channel_o         (pop_channel),
      .pop_tag_o             (pop_tag),
      .pop_discarded_o       (pop_discarded),
      .outcome_push_o        (outcome_push),
      .outcome_kind_o        (outcome_kind),
      .discard_push_o        (discard_push),
      .event_channel_o       (event_channel),
      .buffer_write_o        (buffer_write),
      .buffer_write_address_o(buffer_write_address),
      .buffer_wdata_o        (buffer_wdata),
      .fft_push_o            (fft_push),
      .fft_push_data_o       (fft_push_data)
  );

  // Release of a channel a few cycles after its decision
  logic [SettleCycles:0] release_valid;
  logic [ChannelIndexWidth-1:0] release_channel[SettleCycles+1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      release_valid <= '0;
    end else begin
      release_valid <= {release_valid[SettleCycles-1:0], step_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    release_channel[0] <= step_channel;
    for (int index = 1; index <= SettleCycles; index++) begin
      release_channel[index] <= release_channel[index-1];
    end
  end

  assign acq.update_valid = update_valid;
  assign acq.update_channel = update_channel;
  assign acq.update_mode = update_mode;
  assign acq.update_flush = update_flush;
  assign acq.update_result = update_result;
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
      chained <= '0;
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

        if (step_valid && (step_channel == ChannelIndexWidth'(channel))) begin
          if (step_wait) begin
            waiting[channel] <= 1'b1;
          end else if (step_unwait) begin
            waiting[channel] <= 1'b0;
          end
        end

        // A window put in place by a command starts unseen, even if ARM and CANCEL together kept
        // the active set live throughout
        if (window_new[channel] || !window_valid[channel]) begin
          window_seen[channel] <= 1'b0;
        end else if (step_valid && (step_channel == ChannelIndexWidth'(channel))) begin
          window_seen[channel] <= step_seen;
        end

        // CANCEL ends a chain's hold on its window, also against a step decided in the same cycle
        if (window_cancel[channel]) begin
          chained[channel] <= 1'b0;
        end else if (step_valid && (step_channel == ChannelIndexWidth'(channel))) begin
          chained[channel] <= step_chained;
        end

        // A step entering in the cycle of a command wins, because its view already shows the new
        // window
        if (window_read && (cfg.window_read_channel == ChannelIndexWidth'(channel))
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
