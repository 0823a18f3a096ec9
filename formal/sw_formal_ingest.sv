// Formal harness for ingest and issue

module sw_formal_ingest
  import sw_pkg::*;
  import sw_ctx_pkg::*;
#(
    parameter int unsigned NumChannels = 2,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels),
    localparam int unsigned FillWidth = RingAddrWidth + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    s_axis_tvalid_i,
    input logic [            31:0] s_axis_tdata_i,
    input logic [ChannelWidth-1:0] s_axis_tuser_i,
    input logic [ NumChannels-1:0] enable_i,

    input logic                                pull_valid_i,
    input logic        [ChannelIndexWidth-1:0] pull_channel_i,
    input logic                                update_valid_i,
    input logic        [ChannelIndexWidth-1:0] update_channel_i,
    input mode_e                               update_mode_i,
    input logic                                update_flush_i,
    input acq_result_t                         update_result_i,

    input logic                          writeback_valid_i,
    input logic  [ChannelIndexWidth-1:0] writeback_channel_i,
    input mode_e                         writeback_mode_i,
    input step_t                         writeback_step_i,
    input logic                          writeback_flush_i,
    input logic                          writeback_rearm_wait_i,
    input logic                          writeback_wait_header_i,
    input logic                          writeback_wait_descriptor_i,

    input logic [NumChannels-1:0] room_i,
    input logic [NumChannels-1:0] header_ready_i,
    input logic [NumChannels-1:0] descriptor_free_i
);

  logic started = 1'b0;
  logic s_axis_tready;

  sw_cfg_if #(.NumChannels(NumChannels)) cfg ();
  sw_acq_if #(.NumChannels(NumChannels)) acq ();
  sw_issue_if #(.NumChannels(NumChannels)) issue ();
  sw_writeback_if #(.NumChannels(NumChannels)) writeback ();
  sw_soft_if #(.NumChannels(NumChannels)) soft_ring ();
  sw_header_if #(.NumChannels(NumChannels)) header ();
  sw_descriptor_if #(.NumChannels(NumChannels)) descriptor ();
  sw_event_if #(.NumChannels(NumChannels)) events ();

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // Neighbours
  assign cfg.enable = enable_i;
  assign acq.pull_valid = pull_valid_i;
  assign acq.pull_channel = pull_channel_i;
  assign acq.update_valid = update_valid_i;
  assign acq.update_channel = update_channel_i;
  assign acq.update_mode = update_mode_i;
  assign acq.update_flush = update_flush_i;
  assign acq.update_result = update_result_i;
  assign writeback.valid = writeback_valid_i;
  assign writeback.channel = writeback_channel_i;
  assign writeback.ctx = '0;
  assign writeback.mode = writeback_mode_i;
  assign writeback.step = writeback_step_i;
  assign writeback.flush = writeback_flush_i;
  assign writeback.rearm_wait = writeback_rearm_wait_i;
  assign writeback.wait_header = writeback_wait_header_i;
  assign writeback.wait_descriptor = writeback_wait_descriptor_i;
  assign soft_ring.room = room_i;
  assign header.ready = header_ready_i;
  assign descriptor.free = descriptor_free_i;

  sw_ingest #(
      .NumChannels(NumChannels)
  ) u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .cfg            (cfg),
      .acq            (acq),
      .issue          (issue),
      .writeback      (writeback),
      .soft_ring      (soft_ring),
      .header         (header),
      .descriptor     (descriptor),
      .events         (events)
  );

  // Symbols issued and not yet retired
  logic [NumChannels-1:0] issued;
  logic [NumChannels-1:0] issued_flush;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issued <= '0;
      issued_flush <= '0;
    end else begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        if (issue.valid && issue.channel == ChannelIndexWidth'(ch)) begin
          issued[ch] <= 1'b1;
          issued_flush[ch] <= issue.flush;
        end else if (writeback_valid_i && writeback_channel_i == ChannelIndexWidth'(ch)) begin
          issued[ch] <= 1'b0;
        end
      end
    end
  end

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    mode_e mode;
    logic in_flight;
    logic issue_here;
    logic write_here;
    logic retired_once;
    logic [CountWidth-1:0] write_distance;
    logic overflow;
    logic pending;
    logic [CountWidth-1:0] count;
    logic [CountWidth-1:0] cursor;
    logic signed [FillWidth-1:0] fill;
    logic [CountWidth-1:0] fill_wide;

    assign mode = u_ingest.mode_q[ch];
    assign in_flight = u_ingest.in_flight_q[ch];
    assign issue_here = issue.valid && issue.channel == ChannelIndexWidth'(ch);
    assign write_here = u_ingest.write_request &&
        u_ingest.input_channel_q == ChannelIndexWidth'(ch);
    assign write_distance = count - 1'b1 - cursor;
    assign overflow = u_ingest.overflow_q[ch];
    assign pending = u_ingest.input_valid_q && u_ingest.input_channel_q == ChannelIndexWidth'(ch);
    assign count = u_ingest.sample_count_q[ch];
    assign cursor = u_ingest.cursor_q[ch];
    assign fill = u_ingest.fill_q[ch];
    assign fill_wide = CountWidth'(fill);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        retired_once <= 1'b0;
      end else if (writeback_valid_i && writeback_channel_i == ChannelIndexWidth'(ch)) begin
        retired_once <= 1'b1;
      end
    end

    // The demodulator retires only symbols it was issued, and a flush issue either flushes or
    // leaves the cursor. Acquisition pulls and updates only channels in search or acquire.
    // The ingest checkers assert all three in simulation.
    always_comb begin
      if (rst_ni && writeback_valid_i && writeback_channel_i == ChannelIndexWidth'(ch)) begin
        assume (issued[ch] && !issue_here);
        assume (!issued_flush[ch] || writeback_flush_i || writeback_step_i.advance == '0);
      end
      if (rst_ni && pull_valid_i && pull_channel_i == ChannelIndexWidth'(ch)) begin
        assume (acq.sample_ready[ch] && (mode == ModeSearch || mode == ModeAcquire));
      end
      if (rst_ni && update_valid_i && update_channel_i == ChannelIndexWidth'(ch)) begin
        assume (mode == ModeSearch || mode == ModeAcquire);
      end
    end

    a_one_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !issue_here || !issued[ch]);
    a_issue_tracked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !issue_here || (in_flight && mode == ModeTrack));
    a_flight_only_tracked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !in_flight || mode == ModeTrack);
    // A sample counted but still in the input register is not yet in the fill
    a_fill_tracks_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mode == ModeIdle || overflow || fill_wide == count - cursor - CountWidth'(pending));
    a_fill_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill <= $signed(
        FillWidth'(RingDepth)
    ) && fill > -$signed(
        FillWidth'(2 ** StepWidth)
    ));
    a_no_overwrite :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !write_here || write_distance < CountWidth'(RingDepth) || write_distance[CountWidth-1]);
    a_retired_after_issue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !issued[ch] || in_flight);

    // Reachability, a second symbol after the first one retired
    c_issue_again :
    cover property (@(posedge clk_i) disable iff (!rst_ni) issue_here && retired_once);
  end

endmodule
