// Flop FIFO with valid/ready on both sides

module sw_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     Width-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     Width-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;

  // Packed, so synthesis keeps the entries in flops whatever their size
  logic [Depth-1:0][Width-1:0] storage;
  logic [PointerWidth-1:0] head;
  logic [PointerWidth-1:0] tail;
  logic [CountWidth-1:0] count;
  logic push;
  logic pop;

  assign in_ready_o = (count != CountWidth'(Depth));
  assign out_valid_o = (count != '0);
  assign out_data_o = storage[head];
  assign count_o = count;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        tail <= (tail == PointerWidth'(Depth - 1)) ? '0 : tail + 1'b1;
      end
      if (pop) begin
        head <= (head == PointerWidth'(Depth - 1)) ? '0 : head + 1'b1;
      end
      count <= count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      storage[tail] <= in_data_i;
    end
  end

endmodule
