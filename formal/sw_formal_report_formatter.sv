// Formal harness for the report formatter and its output stream

module sw_formal_report_formatter #(
    parameter int unsigned NumChannels = 2,
    parameter int unsigned DataDepth = 4,
    localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             queue_valid_i,
    input logic                [ChannelIndexWidth-1:0]      queue_channel_i,
    input logic                                             queue_slot_i,
    input sw_pkg::status_e                                  queue_status_i,
    input logic                [ sw_pkg::MaxDepth-1:0][7:0] queue_corrected_i,
    input sw_pkg::descriptor_t                              descriptor_i,
    input logic                                             read_ready_i,
    input logic                                             data_valid_i,
    input logic                [                 63:0]      data_i,
    input logic                                             m_axis_tready_i
);

  localparam int unsigned WordIndexWidth = $clog2(sw_pkg::SlotWordsPerCodeword);
  localparam int unsigned SlotAddrWidth = sw_pkg::DepthWidth + WordIndexWidth;

  logic started = 1'b0;
  logic queue_ready;
  logic descriptor_read;
  logic [ChannelIndexWidth-1:0] descriptor_channel;
  logic descriptor_slot;
  logic read_valid;
  logic [ChannelIndexWidth-1:0] read_channel;
  logic [SlotAddrWidth-1:0] read_address;
  logic release_valid;
  logic [ChannelIndexWidth-1:0] release_channel;
  logic tvalid;
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic tlast;
  logic tuser;
  logic done_valid;
  logic [ChannelIndexWidth-1:0] done_channel;
  logic done_slot;
  sw_pkg::status_e done_status;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // Slot data comes back only for reads already made, as the RS payload store guarantees
  logic [3:0] reads_open;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reads_open <= '0;
    end else begin
      reads_open <= reads_open + 4'(read_valid && read_ready_i) - 4'(data_valid_i);
    end
  end

  always_comb begin
    if (rst_ni && data_valid_i) begin
      assume (reads_open != '0);
    end
  end

  sw_report_formatter #(
      .NumChannels(NumChannels),
      .DataDepth  (DataDepth)
  ) u_formatter (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .queue_valid_i       (queue_valid_i),
      .queue_ready_o       (queue_ready),
      .queue_channel_i     (queue_channel_i),
      .queue_slot_i        (queue_slot_i),
      .queue_status_i      (queue_status_i),
      .queue_corrected_i   (queue_corrected_i),
      .descriptor_read_o   (descriptor_read),
      .descriptor_channel_o(descriptor_channel),
      .descriptor_slot_o   (descriptor_slot),
      .descriptor_i        (descriptor_i),
      .read_valid_o        (read_valid),
      .read_ready_i        (read_ready_i),
      .read_channel_o      (read_channel),
      .read_address_o      (read_address),
      .data_valid_i        (data_valid_i),
      .data_i              (data_i),
      .release_valid_o     (release_valid),
      .release_channel_o   (release_channel),
      .m_axis_tvalid_o     (tvalid),
      .m_axis_tready_i     (m_axis_tready_i),
      .m_axis_tdata_o      (tdata),
      .m_axis_tkeep_o      (tkeep),
      .m_axis_tlast_o      (tlast),
      .m_axis_tuser_o      (tuser),
      .done_valid_o        (done_valid),
      .done_channel_o      (done_channel),
      .done_slot_o         (done_slot),
      .done_status_o       (done_status)
  );

  // Report beats of the burst on the stream
  logic [2:0] report_beat;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_beat <= '0;
    end else if (tvalid && m_axis_tready_i) begin
      if (tlast) begin
        report_beat <= '0;
      end else if (report_beat != 3'd4) begin
        report_beat <= report_beat + 1'b1;
      end
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i) rst_ni || !tvalid);
  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      tvalid && !m_axis_tready_i
  ) || (tvalid && tdata == $past(
      tdata
  ) && tkeep == $past(
      tkeep
  ) && tlast == $past(
      tlast
  ) && tuser == $past(
      tuser
  )));
  a_report_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tvalid || tuser == (report_beat < 3'd4));
  a_last_after_report :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tvalid && tlast) || report_beat >= 3'd3);
  a_keep_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tvalid && (tuser || !tlast)) || tkeep == 8'hFF);

  // Reachability
  c_payload_report :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid && done_status == sw_pkg::StatusOk && !tuser);
  c_two_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_formatter.u_formal_formatter_chk.pending == 2'd2);

endmodule
