// Round-robin arbiter with a registered priority mask and tree priority encoders

module sw_ingest_arbiter #(
    parameter int unsigned Width = 32,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Width-1:0] request_i,
    input  logic                  advance_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  localparam int unsigned Padded = 1 << IndexWidth;

  // Lowest set bit, one mux level per index bit
  function automatic logic [IndexWidth-1:0] lowest_index(input logic [Padded-1:0] bits);
    logic [Padded-1:0] present;
    logic [IndexWidth-1:0] index[Padded];
    present = bits;
    for (int node = 0; node < Padded; node++) begin
      index[node] = '0;
    end
    for (int level = 0; level < IndexWidth; level++) begin
      for (int node = 0; node < (Padded >> (level + 1)); node++) begin
        index[node] = present[2*node] ? index[2*node] : (index[2*node+1] | IndexWidth'(1 << level));
        present[node] = present[2*node] | present[2*node+1];
      end
    end
    return index[0];
  endfunction

  logic [Width-1:0] mask_q;
  logic [Width-1:0] masked;
  logic [IndexWidth-1:0] masked_index;
  logic [IndexWidth-1:0] plain_index;

  assign masked = request_i & mask_q;
  assign masked_index = lowest_index(Padded'(masked));
  assign plain_index = lowest_index(Padded'(request_i));
  assign valid_o = |request_i;
  assign index_o = (|masked) ? masked_index : plain_index;

  // Channels above the last grant go first next time
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      for (int bit_index = 0; bit_index < Width; bit_index++) begin
        mask_q[bit_index] <= (bit_index > int'(index_o));
      end
    end
  end

endmodule
