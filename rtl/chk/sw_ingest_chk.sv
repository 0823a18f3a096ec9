// Assertions for the ingest and context store

module sw_ingest_chk
  import sw_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned FillWidth = 10,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic s_axis_tready_o,

    // Channel table
    input mode_e                         mode_q        [NumChannels],
    input logic        [ CountWidth-1:0] cursor_q      [NumChannels],
    input logic signed [  FillWidth-1:0] fill_q        [NumChannels],
    input logic        [ CountWidth-1:0] sample_count_q[NumChannels],
    input logic        [NumChannels-1:0] in_flight_q,

    // Ring writes
    input logic                         write_request,
    input logic [ChannelIndexWidth-1:0] input_channel_q,

    // Acquisition port
    input logic                         pull_valid,
    input logic                         pull_ready,
    input logic [ChannelIndexWidth-1:0] pull_channel,
    input logic [      NumChannels-1:0] sample_ready,
    input logic                         sample_valid,
    input logic [ChannelIndexWidth-1:0] sample_channel,
    input logic                         update_valid,
    input logic [ChannelIndexWidth-1:0] update_channel,

    // Issue and retirement
    input logic                         issue_valid,
    input logic [ChannelIndexWidth-1:0] issue_channel,
    input logic                         issue_flush,
    input logic                         writeback_valid,
    input logic [ChannelIndexWidth-1:0] writeback_channel,
    input logic                         return_last,
    input logic                         collect_fire,
    input logic                         collect_flush
);

  logic [NumChannels-1:0] issued_q;
  logic pull_accepted;
  logic [CountWidth-1:0] write_number;
  logic [CountWidth-1:0] write_distance;

  assign pull_accepted  = pull_valid && pull_ready;
  assign write_number   = sample_count_q[input_channel_q] - 1'b1;
  assign write_distance = write_number - cursor_q[input_channel_q];

  // Symbols issued and not yet retired
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      if (issue_valid) begin
        issued_q[issue_channel] <= 1'b1;
      end
      if (writeback_valid) begin
        issued_q[writeback_channel] <= 1'b0;
      end
    end
  end

  // Sample input
  a_ready_follows_reset :
  assert property (@(posedge clk_i) s_axis_tready_o == rst_ni);

  // Ring
  a_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_request |-> write_distance < CountWidth'(RingDepth) || write_distance[CountWidth-1]);

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    a_fill_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q[ch] <= $signed(
        FillWidth'(RingDepth)
    ) && fill_q[ch] > -$signed(
        FillWidth'(2 ** StepWidth)
    ));

    a_flight_only_tracked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_flight_q[ch] |-> mode_q[ch] == ModeTrack);
  end

  // Acquisition port
  a_pull_ready_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pull_accepted |-> sample_ready[pull_channel]);

  a_pull_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pull_accepted |-> mode_q[pull_channel] == ModeSearch || mode_q[pull_channel] == ModeAcquire);

  a_sample_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pull_accepted |-> ##3 sample_valid && sample_channel == $past(
      pull_channel, 3
  ));

  a_sample_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_valid |-> $past(pull_accepted, 3));

  a_update_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_valid |-> mode_q[update_channel] == ModeSearch ||
          mode_q[update_channel] == ModeAcquire);

  // Issue and retirement
  a_one_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid |-> !issued_q[issue_channel]);

  a_issue_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid |-> in_flight_q[issue_channel] && mode_q[issue_channel] == ModeTrack);

  a_writeback_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      writeback_valid |-> issued_q[writeback_channel]);

  a_issue_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid |=> !issue_valid [* IssueSamples - 1]);

  a_last_sample_on_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      return_last |-> collect_fire && !collect_flush);

  a_flush_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid && !issue_flush |-> $past(
      return_last
  ));

endmodule

bind sw_ingest sw_ingest_chk #(
    .NumChannels(NumChannels),
    .FillWidth  (FillWidth)
) u_ingest_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .s_axis_tready_o  (s_axis_tready_o),
    .mode_q           (mode_q),
    .cursor_q         (cursor_q),
    .fill_q           (fill_q),
    .sample_count_q   (sample_count_q),
    .in_flight_q      (in_flight_q),
    .write_request    (write_request),
    .input_channel_q  (input_channel_q),
    .pull_valid       (acq.pull_valid),
    .pull_ready       (acq.pull_ready),
    .pull_channel     (acq.pull_channel),
    .sample_ready     (acq.sample_ready),
    .sample_valid     (acq.sample_valid),
    .sample_channel   (acq.sample_channel),
    .update_valid     (acq.update_valid),
    .update_channel   (acq.update_channel),
    .issue_valid      (issue.valid),
    .issue_channel    (issue.channel),
    .issue_flush      (issue.flush),
    .writeback_valid  (writeback.valid),
    .writeback_channel(writeback.channel),
    .return_last      (issue_tag_q[1] && index_tag_q[1] == SampleIndexWidth'(IssueSamples - 1)),
    .collect_fire     (u_issue.collect_fire),
    .collect_flush    (u_issue.collect_flush_q)
);
