// Report queue: the decoder's handshake and the queue's bound

module sw_ctrl_queue_chk #(
    parameter int unsigned Depth = 32,
    parameter int unsigned EntryWidth = 72
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic [EntryWidth-1:0] in_entry,
    input logic                  out_valid,
    input logic                  out_ready
);

  int unsigned occupancy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      occupancy <= 0;
    end else begin
      occupancy <= occupancy + 32'(in_valid && in_ready) - 32'(out_valid && out_ready);
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !in_ready && !out_valid);

  a_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid && in_ready |-> occupancy < Depth);
  a_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= Depth);
  a_valid_when_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (occupancy != 0));

  a_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid && !in_ready |=> in_valid && $stable(
      in_entry
  ));

endmodule

bind sw_report_queue sw_ctrl_queue_chk #(
    .Depth     (Depth),
    .EntryWidth($bits(in_entry))
) u_queue_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .in_valid (in_valid_i),
    .in_ready (in_ready_o),
    .in_entry (in_entry),
    .out_valid(out_valid_o),
    .out_ready(out_ready_i)
);
