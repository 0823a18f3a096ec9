// Assertions on the Reed-Solomon decoder ports and report ordering

module sw_rs_decoder_chk
  import sw_pkg::DepthWidth;
  import sw_pkg::SlotWordsPerCodeword;
  import sw_pkg::status_e;
  import sw_pkg::StatusOk;
  import sw_pkg::StatusRsFail;
  import sw_pkg::header_t;
  import sw_pkg::RsT8;
  import sw_pkg::RsTMax;
  import sw_pkg::CodewordFailed;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8,
    parameter int unsigned JobDepth = 34,
    parameter int unsigned OrderDepth = 66,
    localparam int unsigned ChannelBits = $clog2(NumChannels),
    localparam int unsigned SlotAddrWidth = DepthWidth + $clog2(SlotWordsPerCodeword)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                in_valid_i,
    input logic                                in_ready_i,
    input logic    [     ChannelBits-1:0]      in_channel_i,
    input logic                                in_slot_i,
    input logic                                in_marker_i,
    input status_e                             in_status_i,
    input logic                                in_first_i,
    input logic                                in_last_i,
    input logic    [                 7:0]      in_data_i,
    input header_t                             in_header_i,
    input logic    [     NumChannels-1:0]      slot_free_i,
    input logic                                report_valid_i,
    input logic                                report_ready_i,
    input logic    [     ChannelBits-1:0]      report_channel_i,
    input logic                                report_slot_i,
    input status_e                             report_status_i,
    input logic    [sw_pkg::MaxDepth-1:0][7:0] report_corrected_i,
    input logic                                read_valid_i,
    input logic                                read_ready_i,
    input logic    [     ChannelBits-1:0]      read_channel_i,
    input logic    [   SlotAddrWidth-1:0]      read_address_i,
    input logic                                data_valid_i,
    input logic                                release_valid_i,
    input logic    [     ChannelBits-1:0]      release_channel_i,
    input logic                                input_slot_write_i,
    input logic                                correction_write_i,
    input logic                                job_push_i,
    input logic    [                31:0]      job_count_i,
    input logic                                order_push_i,
    input logic    [                31:0]      order_count_i
);

  localparam int unsigned MaxOutstanding = 2;

  logic in_accept;
  logic report_accept;
  logic read_accept;
  logic burst_end;

  assign in_accept = in_valid_i && in_ready_i;
  assign report_accept = report_valid_i && report_ready_i;
  assign read_accept = read_valid_i && read_ready_i;
  assign burst_end = in_accept && (in_marker_i || in_last_i);

  // Handshakes
  a_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_i |=> in_valid_i &&
      $stable(
      {in_channel_i, in_slot_i, in_marker_i, in_status_i, in_first_i, in_last_i,
               in_data_i, in_header_i}
  ));

  a_report_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_valid_i && !report_ready_i |=> report_valid_i &&
      $stable(
      {report_channel_i, report_slot_i, report_status_i, report_corrected_i}
  ));

  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_i && !read_ready_i |=> read_valid_i && $stable(
      {read_channel_i, read_address_i}
  ));

  a_read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_accept |-> ##2 data_valid_i);

  a_data_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid_i |-> $past(read_accept, 2));

  c_read_held_by_correction :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_valid_i && !read_ready_i);

  c_report_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) report_valid_i && !report_ready_i);

  // Slot ownership
  a_first_into_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_accept && in_first_i && !in_marker_i |-> slot_free_i[in_channel_i]);

  a_release_of_held_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i |-> !slot_free_i[release_channel_i]);

  // Resources
  a_one_slot_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(input_slot_write_i && correction_write_i));

  a_job_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_push_i |-> job_count_i < JobDepth);

  a_order_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      order_push_i |-> order_count_i < OrderDepth);

  // One report per burst, and at most two bursts of a channel between input and report
  logic [NumChannels-1:0][1:0] outstanding_q;
  logic [NumChannels-1:0] t8_q;
  logic [NumChannels-1:0][DepthWidth-1:0] depth_m1_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        outstanding_q[c] <= outstanding_q[c] + 2'(burst_end && in_channel_i == ChannelBits'(c)) -
            2'(report_accept && report_channel_i == ChannelBits'(c));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_accept && in_first_i && !in_marker_i) begin
      t8_q[in_channel_i] <= (in_header_i.rs_code == RsT8);
      depth_m1_q[in_channel_i] <= in_header_i.depth_m1;
    end
  end

  a_report_has_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      report_accept |-> outstanding_q[report_channel_i] != '0);

  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_end |-> outstanding_q[in_channel_i] < 2'(MaxOutstanding));

  // A codeword is reported as correct only within t, and the status follows the entries
  logic report_consistent;

  always_comb begin
    logic any_failed;
    logic [7:0] t_value;
    any_failed = 1'b0;
    report_consistent = 1'b1;
    t_value = t8_q[report_channel_i] ? 8'(RsTMax / 2) : 8'(RsTMax);
    if (report_status_i == StatusOk || report_status_i == StatusRsFail) begin
      for (int c = 0; c < sw_pkg::MaxDepth; c++) begin
        if (c <= int'(depth_m1_q[report_channel_i])) begin
          if (report_corrected_i[c] == CodewordFailed) begin
            any_failed = 1'b1;
          end else if (report_corrected_i[c] > t_value) begin
            report_consistent = 1'b0;
          end
        end else if (report_corrected_i[c] != '0) begin
          report_consistent = 1'b0;
        end
      end
      if (any_failed != (report_status_i == StatusRsFail)) begin
        report_consistent = 1'b0;
      end
    end else if (report_corrected_i != '0) begin
      report_consistent = 1'b0;
    end
  end

  a_report_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_valid_i |-> report_consistent);

endmodule

bind sw_rs_decoder sw_rs_decoder_chk #(
    .NumChannels(NumChannels),
    .MaxDepth   (MaxDepth),
    .JobDepth   (JobDepth),
    .OrderDepth (OrderDepth)
) u_rs_decoder_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .in_valid_i        (decoded.valid),
    .in_ready_i        (decoded.ready),
    .in_channel_i      (decoded.channel),
    .in_slot_i         (decoded.slot),
    .in_marker_i       (decoded.marker),
    .in_status_i       (decoded.status),
    .in_first_i        (decoded.first),
    .in_last_i         (decoded.last),
    .in_data_i         (decoded.data),
    .in_header_i       (decoded.header),
    .slot_free_i       (decoded.slot_free),
    .report_valid_i    (report.valid),
    .report_ready_i    (report.ready),
    .report_channel_i  (report.channel),
    .report_slot_i     (report.slot),
    .report_status_i   (report.status),
    .report_corrected_i(report.corrected),
    .read_valid_i      (report.read_valid),
    .read_ready_i      (report.read_ready),
    .read_channel_i    (report.read_channel),
    .read_address_i    (report.read_address),
    .data_valid_i      (report.data_valid),
    .release_valid_i   (report.release_valid),
    .release_channel_i (report.release_channel),
    .input_slot_write_i(input_slot_write),
    .correction_write_i(correction_write),
    .job_push_i        (job_push),
    .job_count_i       (32'(job_count)),
    .order_push_i      (order_push),
    .order_count_i     (32'(order_count))
);
