// Signed by unsigned multiplier over two registered stages

module sw_demod_multiplier #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 16,
    localparam int unsigned ProductWidth = AWidth + BWidth
) (
    input  logic                           clk_i,
    input  logic signed [      AWidth-1:0] a_i,
    input  logic        [      BWidth-1:0] b_i,
    output logic signed [ProductWidth-1:0] product_o
);

  // Partial products on the two halves of b, then their sum
  localparam int unsigned LowWidth = BWidth / 2;
  localparam int unsigned HighWidth = BWidth - LowWidth;

  logic signed [AWidth+HighWidth:0] high_product;
  logic signed [ AWidth+LowWidth:0] low_product;

  always_ff @(posedge clk_i) begin
    high_product <= a_i * $signed({1'b0, b_i[BWidth-1:LowWidth]});
    low_product  <= a_i * $signed({1'b0, b_i[LowWidth-1:0]});
    product_o    <= (ProductWidth'(high_product) <<< LowWidth) + ProductWidth'(low_product);
  end

endmodule
