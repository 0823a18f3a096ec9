// FIFO occupancy and order against a shift-register model

module sw_formal_fifo_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter int unsigned CountWidth = 3
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic [     Width-1:0] in_data,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     Width-1:0] out_data,
    input logic [CountWidth-1:0] count
);

  logic push;
  logic pop;
  logic [CountWidth-1:0] occupancy;
  logic [CountWidth-1:0] tail;
  logic [Depth-1:0][Width-1:0] model;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign tail = occupancy - CountWidth'(pop);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Entry 0 is the oldest, every pop shifts the model down by one
  always_ff @(posedge clk_i) begin
    for (int index = 0; index < Depth; index++) begin
      if (push && tail == CountWidth'(index)) begin
        model[index] <= in_data;
      end else if (pop && index < Depth - 1) begin
        model[index] <= model[index+1];
      end
    end
  end

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == occupancy);
  a_ready_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready == (occupancy != CountWidth'(Depth)));
  a_valid_when_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (occupancy != '0));
  a_oldest_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid || out_data == model[0]);

endmodule

bind sw_fifo sw_formal_fifo_chk #(
    .Width     (Width),
    .Depth     (Depth),
    .CountWidth(CountWidth)
) u_formal_fifo_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .in_valid (in_valid_i),
    .in_ready (in_ready_o),
    .in_data  (in_data_i),
    .out_valid(out_valid_o),
    .out_ready(out_ready_i),
    .out_data (out_data_o),
    .count    (count_o)
);
