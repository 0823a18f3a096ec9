// Ingest and context store. Every accepted sample is counted and written into its channel's
// 256-sample ring, and all rings share one single-port RAM in which writes go first. A channel
// table in flops holds each channel's mode, cursor, fill and fetch step and is written by
// acquisition, by the demodulator write-back and by the enable bits. Acquisition pulls samples at
// the cursor, and tracked channels are issued to the demodulator round robin.

module sw_ingest
  import sw_pkg::*;
  import sw_ctx_pkg::*;
#(
    parameter int unsigned NumChannels = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    s_axis_tvalid_i,
    output logic                    s_axis_tready_o,
    // Bits 15:12 and 31:28 are lane padding and carry nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            31:0] s_axis_tdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ChannelWidth-1:0] s_axis_tuser_i,

    sw_cfg_if.ingest         cfg,
    sw_acq_if.ingest         acq,
    sw_issue_if.source       issue,
    sw_writeback_if.sink     writeback,
    sw_soft_if.monitor       soft_ring,
    sw_header_if.monitor     header,
    sw_descriptor_if.monitor descriptor,
    sw_event_if.source       events
);

  localparam int unsigned ChannelIndexWidth = $clog2(NumChannels);
  localparam int unsigned RingAddressWidth = ChannelIndexWidth + RingAddrWidth;
  localparam int unsigned RingWords = NumChannels * RingDepth;
  localparam int unsigned SampleIndexWidth = $clog2(IssueSamples);
  localparam int unsigned HighWidth = CountWidth - RingAddrWidth;

  // Fill runs from a few samples below zero, when a step moves the cursor past the last written
  // sample, up to a full ring.
  localparam int unsigned FillWidth = RingAddrWidth + 2;
  localparam logic signed [FillWidth-1:0] RingFull = FillWidth'(RingDepth);

  localparam step_t InitialStep = '{
      advance: '0,
      fetch_offset: '0,
      need: StepWidth'(IssueSamples)
  };

  typedef logic signed [FillWidth-1:0] fill_t;

  // Adds a step of a few samples with the carry rippled into the high part as an increment
  function automatic logic [CountWidth-1:0] advance_count(input logic [CountWidth-1:0] count,
                                                          input logic [StepWidth-1:0] step);
    logic [RingAddrWidth:0] low;
    low = {1'b0, count[RingAddrWidth-1:0]} + (RingAddrWidth + 1)'(step);
    return {
      count[CountWidth-1:RingAddrWidth] + HighWidth'(low[RingAddrWidth]), low[RingAddrWidth-1:0]
    };
  endfunction

  // Channel table
  mode_e mode_q[NumChannels];
  logic [CountWidth-1:0] cursor_q[NumChannels];
  fill_t fill_q[NumChannels];
  step_t step_q[NumChannels];
  acq_result_t result_q[NumChannels];
  logic [NumChannels-1:0] in_flight_q;
  logic [NumChannels-1:0] first_pending_q;
  logic [NumChannels-1:0] wait_header_q;
  logic [NumChannels-1:0] wait_descriptor_q;
  logic [NumChannels-1:0] rearm_wait_q;
  logic [NumChannels-1:0] rearm_known_q;
  logic [NumChannels-1:0] fresh_q;
  logic [NumChannels-1:0] overflow_q;
  logic [CountWidth-1:0] rearm_at_q[NumChannels];
  logic [CountWidth-1:0] sample_count_q[NumChannels];

  mode_e mode_d[NumChannels];
  logic [CountWidth-1:0] cursor_d[NumChannels];
  fill_t fill_d[NumChannels];
  step_t step_d[NumChannels];
  acq_result_t result_d[NumChannels];
  logic [NumChannels-1:0] in_flight_d;
  logic [NumChannels-1:0] first_pending_d;
  logic [NumChannels-1:0] wait_header_d;
  logic [NumChannels-1:0] wait_descriptor_d;
  logic [NumChannels-1:0] rearm_wait_d;
  logic [NumChannels-1:0] rearm_known_d;
  logic [NumChannels-1:0] fresh_d;
  logic [NumChannels-1:0] overflow_d;

  logic [NumChannels-1:0] disable_request;
  logic [NumChannels-1:0] writable;
  logic [NumChannels-1:0] candidate;
  logic [NumChannels-1:0] flush_wanted;

  // Sample input
  logic accept;
  logic stray;
  logic [ChannelIndexWidth-1:0] input_channel;

  logic input_valid_q;
  logic [ChannelIndexWidth-1:0] input_channel_q;
  sample_t input_sample_q;
  logic [RingAddrWidth-1:0] input_number_q;
  logic stray_q;

  // Ring port
  logic write_request;
  logic drop;
  logic pull_grant;
  logic issue_read_request;
  logic issue_read_grant;
  logic [RingAddressWidth-1:0] issue_read_address;
  logic [SampleIndexWidth-1:0] issue_read_index;
  logic last_pull_q;
  logic [CountWidth-1:0] pull_cursor;
  logic [CountWidth-1:0] pull_next_cursor;

  logic port_enable_q;
  logic port_write_q;
  logic [RingAddressWidth-1:0] port_address_q;
  sample_t port_wdata_q;
  sample_t ring_rdata;

  // Read tags, one per RAM pipeline stage
  logic pull_tag_q[2];
  logic issue_tag_q[2];
  logic [SampleIndexWidth-1:0] index_tag_q[2];
  logic [ChannelIndexWidth-1:0] channel_tag_q[2];
  logic [CountWidth-1:0] number_tag_q[2];

  // Write-back, registered
  logic writeback_valid_q;
  logic [ChannelIndexWidth-1:0] writeback_channel_q;
  mode_e writeback_mode_q;
  step_t writeback_step_q;
  logic writeback_flush_q;
  logic writeback_rearm_wait_q;
  logic writeback_rearm_known_q;
  logic [CountWidth-1:0] writeback_rearm_at_q;
  logic writeback_wait_header_q;
  logic writeback_wait_descriptor_q;
  logic [CountWidth-1:0] writeback_next_cursor;

  // Issue pick
  logic pick;
  logic [ChannelIndexWidth-1:0] pick_channel;

  // Sample input
  assign s_axis_tready_o = rst_ni;
  assign accept = s_axis_tvalid_i && rst_ni;
  assign stray = accept && ({1'b0, s_axis_tuser_i} >= (ChannelWidth + 1)'(NumChannels));
  assign input_channel = s_axis_tuser_i[ChannelIndexWidth-1:0];

  // One incrementer per channel keeps the port decode off the carry chain
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sample_count_q <= '{default: '0};
    end else begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (accept && !stray && input_channel == ChannelIndexWidth'(ch)) begin
          sample_count_q[ch] <= sample_count_q[ch] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      input_valid_q <= 1'b0;
      stray_q       <= 1'b0;
    end else begin
      input_valid_q <= accept && !stray;
      stray_q       <= stray;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      input_channel_q <= input_channel;
      input_sample_q  <= '{i: s_axis_tdata_i[11:0], q: s_axis_tdata_i[27:16]};
      input_number_q  <= sample_count_q[input_channel][RingAddrWidth-1:0];
    end
  end

  assign cfg.stray_sample = stray_q;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_status
    assign cfg.mode[ch] = mode_q[ch];
    assign cfg.sample_count[ch] = sample_count_q[ch];
    assign acq.mode[ch] = mode_q[ch];
  end

  // Channel conditions
  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      disable_request[ch] = !cfg.enable[ch] && mode_q[ch] != ModeIdle;
      writable[ch] = mode_q[ch] != ModeIdle && !overflow_q[ch] && fill_q[ch] != RingFull;
      acq.sample_ready[ch] = fill_q[ch] > fill_t'(0);
      flush_wanted[ch] = disable_request[ch] || overflow_q[ch];
      candidate[ch] = mode_q[ch] == ModeTrack && !in_flight_q[ch] && (flush_wanted[ch] ||
          (fill_q[ch] >= fill_t'(step_q[ch].need) && soft_ring.room[ch] &&
          (!wait_header_q[ch] || header.ready[ch]) &&
          (!wait_descriptor_q[ch] || descriptor.free[ch])));
    end
  end

  assign acq.fresh = fresh_q;
  assign acq.rearm_wait = rearm_wait_q;
  assign acq.rearm_known = rearm_known_q;
  assign acq.rearm_at = rearm_at_q;
  assign acq.disable_request = disable_request;
  assign acq.overflow = overflow_q;

  // Ring port arbitration. Pulls and issue reads take turns when both wait.
  assign write_request = input_valid_q && writable[input_channel_q];
  assign drop = input_valid_q && mode_q[input_channel_q] != ModeIdle && !writable[input_channel_q];
  assign acq.pull_ready = !write_request && !(issue_read_request && last_pull_q);
  assign pull_grant = acq.pull_valid && acq.pull_ready;
  assign issue_read_grant = issue_read_request && !write_request && !pull_grant;
  assign pull_cursor = cursor_q[acq.pull_channel];
  assign pull_next_cursor = pull_cursor + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_pull_q   <= 1'b0;
      port_enable_q <= 1'b0;
      port_write_q  <= 1'b0;
    end else begin
      if (pull_grant) begin
        last_pull_q <= 1'b1;
      end else if (issue_read_grant) begin
        last_pull_q <= 1'b0;
      end
      port_enable_q <= write_request || pull_grant || issue_read_grant;
      port_write_q  <= write_request;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_request) begin
      port_address_q <= {input_channel_q, input_number_q};
    end else if (pull_grant) begin
      port_address_q <= {acq.pull_channel, pull_cursor[RingAddrWidth-1:0]};
    end else begin
      port_address_q <= issue_read_address;
    end
    port_wdata_q <= input_sample_q;
  end

  sw_ram_sp #(
      .Depth(RingWords),
      .Width(IqWidth)
  ) u_ring (
      .clk_i    (clk_i),
      .enable_i (port_enable_q),
      .write_i  (port_write_q),
      .address_i(port_address_q),
      .wdata_i  (port_wdata_q),
      .rdata_o  (ring_rdata)
  );

  // Read tags
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pull_tag_q  <= '{default: 1'b0};
      issue_tag_q <= '{default: 1'b0};
    end else begin
      pull_tag_q[0]  <= pull_grant;
      issue_tag_q[0] <= issue_read_grant;
      pull_tag_q[1]  <= pull_tag_q[0];
      issue_tag_q[1] <= issue_tag_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    index_tag_q[0]   <= issue_read_index;
    channel_tag_q[0] <= acq.pull_channel;
    number_tag_q[0]  <= pull_cursor;
    index_tag_q[1]   <= index_tag_q[0];
    channel_tag_q[1] <= channel_tag_q[0];
    number_tag_q[1]  <= number_tag_q[0];
  end

  // Pulled samples, three cycles after acceptance
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acq.sample_valid <= 1'b0;
    end else begin
      acq.sample_valid <= pull_tag_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (pull_tag_q[1]) begin
      acq.sample_channel <= channel_tag_q[1];
      acq.sample         <= ring_rdata;
      acq.sample_count   <= number_tag_q[1];
    end
  end

  // Dropped samples
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      events.valid <= 1'b0;
    end else begin
      events.valid <= drop;
    end
  end

  always_ff @(posedge clk_i) begin
    events.channel <= input_channel_q;
  end

  assign events.kind = EventDropped;

  // Write-back
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      writeback_valid_q <= 1'b0;
    end else begin
      writeback_valid_q <= writeback.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (writeback.valid) begin
      writeback_channel_q         <= writeback.channel;
      writeback_mode_q            <= writeback.mode;
      writeback_step_q            <= writeback.step;
      writeback_flush_q           <= writeback.flush;
      writeback_rearm_wait_q      <= writeback.rearm_wait;
      writeback_rearm_known_q     <= writeback.rearm_known;
      writeback_rearm_at_q        <= writeback.rearm_at;
      writeback_wait_header_q     <= writeback.wait_header;
      writeback_wait_descriptor_q <= writeback.wait_descriptor;
    end
  end

  assign writeback_next_cursor = advance_count(
      cursor_q[writeback_channel_q], writeback_step_q.advance
  );

  // Channel table update. A flush lands after the sample held in the input register, so the
  // cursor takes the count that already includes it and that sample is never counted in the fill.
  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      logic  hit_update;
      logic  hit_writeback;
      logic  hit_pull;
      logic  hit_write;
      logic  flush;
      fill_t delta;

      hit_update = acq.update_valid && acq.update_channel == ChannelIndexWidth'(ch);
      hit_writeback = writeback_valid_q && writeback_channel_q == ChannelIndexWidth'(ch);
      hit_pull = pull_grant && acq.pull_channel == ChannelIndexWidth'(ch);
      hit_write = write_request && input_channel_q == ChannelIndexWidth'(ch);
      flush = 1'b0;

      mode_d[ch] = mode_q[ch];
      step_d[ch] = step_q[ch];
      result_d[ch] = result_q[ch];
      in_flight_d[ch] = in_flight_q[ch];
      first_pending_d[ch] = first_pending_q[ch];
      wait_header_d[ch] = wait_header_q[ch];
      wait_descriptor_d[ch] = wait_descriptor_q[ch];
      rearm_wait_d[ch] = rearm_wait_q[ch];
      rearm_known_d[ch] = rearm_known_q[ch];
      fresh_d[ch] = fresh_q[ch];

      // Enable
      if (cfg.enable[ch] && mode_q[ch] == ModeIdle) begin
        mode_d[ch] = ModeSearch;
        fresh_d[ch] = 1'b1;
        rearm_wait_d[ch] = 1'b0;
        rearm_known_d[ch] = 1'b0;
        flush = 1'b1;
      end

      // Acquisition
      if (hit_update) begin
        mode_d[ch] = acq.update_mode;
        fresh_d[ch] = 1'b0;
        rearm_wait_d[ch] = 1'b0;
        rearm_known_d[ch] = 1'b0;
        flush = flush || acq.update_flush;
        if (acq.update_mode == ModeTrack) begin
          result_d[ch] = acq.update_result;
          first_pending_d[ch] = 1'b1;
          step_d[ch] = InitialStep;
          wait_header_d[ch] = 1'b0;
          wait_descriptor_d[ch] = 1'b0;
        end
      end

      // Retirement
      if (hit_writeback) begin
        mode_d[ch] = (writeback_flush_q && disable_request[ch]) ? ModeIdle : writeback_mode_q;
        step_d[ch] = writeback_step_q;
        wait_header_d[ch] = writeback_wait_header_q;
        wait_descriptor_d[ch] = writeback_wait_descriptor_q;
        rearm_wait_d[ch] = writeback_rearm_wait_q;
        rearm_known_d[ch] = writeback_rearm_known_q;
        fresh_d[ch] = mode_d[ch] == ModeSearch;
        in_flight_d[ch] = 1'b0;
        first_pending_d[ch] = 1'b0;
        flush = flush || writeback_flush_q;
      end

      if (pick && pick_channel == ChannelIndexWidth'(ch)) begin
        in_flight_d[ch] = 1'b1;
      end

      // Cursor and fill
      delta = fill_t'(hit_write) - fill_t'(hit_pull);
      if (hit_writeback) begin
        delta = delta - fill_t'(writeback_step_q.advance);
      end

      if (flush) begin
        cursor_d[ch] = sample_count_q[ch];
        fill_d[ch] = '0;
        overflow_d[ch] = 1'b0;
      end else begin
        cursor_d[ch] = cursor_q[ch];
        if (hit_writeback) begin
          cursor_d[ch] = writeback_next_cursor;
        end else if (hit_pull) begin
          cursor_d[ch] = pull_next_cursor;
        end
        fill_d[ch] = fill_q[ch] + delta;
        overflow_d[ch] = overflow_q[ch] || (drop && input_channel_q == ChannelIndexWidth'(ch));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q            <= '{default: ModeIdle};
      cursor_q          <= '{default: '0};
      fill_q            <= '{default: '0};
      step_q            <= '{default: InitialStep};
      in_flight_q       <= '0;
      first_pending_q   <= '0;
      wait_header_q     <= '0;
      wait_descriptor_q <= '0;
      rearm_wait_q      <= '0;
      rearm_known_q     <= '0;
      fresh_q           <= '0;
      overflow_q        <= '0;
    end else begin
      mode_q            <= mode_d;
      cursor_q          <= cursor_d;
      fill_q            <= fill_d;
      step_q            <= step_d;
      in_flight_q       <= in_flight_d;
      first_pending_q   <= first_pending_d;
      wait_header_q     <= wait_header_d;
      wait_descriptor_q <= wait_descriptor_d;
      rearm_wait_q      <= rearm_wait_d;
      rearm_known_q     <= rearm_known_d;
      fresh_q           <= fresh_d;
      overflow_q        <= overflow_d;
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
  end

  // Sample at which a channel held off after a truncated burst may detect again. It is read
  // only while rearm_known is set, which the same write-back sets.
  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (writeback_valid_q && writeback_channel_q == ChannelIndexWidth'(ch)
          && writeback_rearm_known_q) begin
        rearm_at_q[ch] <= writeback_rearm_at_q;
      end
    end
  end

  // Issue
  sw_ingest_issue #(
      .NumChannels(NumChannels)
  ) u_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .candidate_i        (candidate),
      .flush_i            (flush_wanted),
      .in_flight_i        (in_flight_q),
      .cursor_i           (cursor_q),
      .step_i             (step_q),
      .first_i            (first_pending_q),
      .init_i             (result_q),
      .pick_o             (pick),
      .pick_channel_o     (pick_channel),
      .read_request_o     (issue_read_request),
      .read_address_o     (issue_read_address),
      .read_index_o       (issue_read_index),
      .read_grant_i       (issue_read_grant),
      .return_valid_i     (issue_tag_q[1]),
      .return_index_i     (index_tag_q[1]),
      .return_data_i      (ring_rdata),
      .ctx_write_i        (writeback.valid),
      .ctx_write_channel_i(writeback.channel),
      .ctx_write_data_i   (writeback.ctx),
      .issue              (issue)
  );

endmodule
