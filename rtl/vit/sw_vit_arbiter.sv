// Round-robin pick among requesters

module sw_vit_arbiter #(
    parameter int unsigned Width = 32,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Width-1:0] request_i,
    input  logic                  advance_i,
    output logic                  grant_valid_o,
    output logic [IndexWidth-1:0] grant_index_o
);

  logic [IndexWidth-1:0] pointer;
  logic [Width-1:0] upper;
  logic upper_any;
  logic [IndexWidth-1:0] upper_index;
  logic [IndexWidth-1:0] lower_index;

  always_comb begin
    for (int unsigned index = 0; index < Width; index++) begin
      upper[index] = request_i[index] && (index >= pointer);
    end
  end

  always_comb begin
    upper_any   = 1'b0;
    upper_index = '0;
    lower_index = '0;
    for (int index = Width - 1; index >= 0; index--) begin
      if (upper[index]) begin
        upper_any   = 1'b1;
        upper_index = IndexWidth'(index);
      end
      if (request_i[index]) begin
        lower_index = IndexWidth'(index);
      end
    end
  end

  assign grant_valid_o = |request_i;
  assign grant_index_o = upper_any ? upper_index : lower_index;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pointer <= '0;
    end else if (advance_i && grant_valid_o) begin
      pointer <= (grant_index_o == IndexWidth'(Width - 1)) ? '0 : grant_index_o + 1'b1;
    end
  end

endmodule
