// Formal harness for the flop FIFO, properties come from the bound checker

module sw_formal_fifo #(
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i
);

  logic started = 1'b0;
  logic in_ready;
  logic out_valid;
  logic [Width-1:0] out_data;
  logic [CountWidth-1:0] count;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  sw_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // Reachability
  c_full_pop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      count == CountWidth'(Depth) && out_ready_i && in_valid_i);
  c_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_fifo.head == '0 && u_fifo.tail == '0 &&
      count == CountWidth'(Depth));

endmodule
