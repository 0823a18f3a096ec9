// Formatter: slot reads against credits, one release per payload report, window commands

module sw_ctrl_formatter_chk #(
    parameter int unsigned DataDepth = 4,
    parameter int unsigned ChannelIndexWidth = 5
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         read_valid,
    input logic                         read_ready,
    input logic [ChannelIndexWidth-1:0] read_channel,
    input logic [                  7:0] read_address,
    input logic                         data_valid,
    input logic                         data_pop,
    input logic                         release_valid,
    input logic                         payload_report,
    input logic                         queue_valid,
    input logic                         queue_ready
);

  int unsigned in_flight;
  int unsigned buffered;
  logic release_owed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight    <= 0;
      buffered     <= 0;
      release_owed <= 1'b0;
    end else begin
      in_flight <= in_flight + 32'(read_valid && read_ready) - 32'(data_valid);
      buffered  <= buffered + 32'(data_valid) - 32'(data_pop);
      if (read_valid && read_ready) begin
        release_owed <= 1'b1;
      end
      if (release_valid) begin
        release_owed <= 1'b0;
      end
    end
  end

  a_data_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid |-> in_flight != 0);
  a_within_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight + buffered <= DataDepth);
  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid && !read_ready |=> read_valid && $stable(
      read_channel
  ) && $stable(
      read_address
  ));
  a_release_after_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid |-> release_owed && in_flight == 0 && buffered == 0);
  a_reads_only_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid |-> payload_report);
  a_release_before_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_valid && queue_ready |-> !release_owed || release_valid);

endmodule

bind sw_report_formatter sw_ctrl_formatter_chk #(
    .DataDepth        (DataDepth),
    .ChannelIndexWidth(ChannelIndexWidth)
) u_formatter_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .read_valid    (read_valid_o),
    .read_ready    (read_ready_i),
    .read_channel  (read_channel_o),
    .read_address  (read_address_o),
    .data_valid    (data_valid_i),
    .data_pop      (data_pop),
    .release_valid (release_valid_o),
    .payload_report(payload),
    .queue_valid   (queue_valid_i),
    .queue_ready   (queue_ready_o)
);
