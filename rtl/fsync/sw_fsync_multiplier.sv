// Signed multiply over two registered stages, the second operand split in two. Only the
// product bits from ResultLsb upwards are kept.

module sw_fsync_multiplier #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 16,
    parameter int unsigned SplitWidth = 8,
    parameter int unsigned ResultLsb = 0,
    parameter int unsigned ResultWidth = AWidth + BWidth
) (
    input  logic                          clk_i,
    input  logic signed [     AWidth-1:0] a_i,
    input  logic signed [     BWidth-1:0] b_i,
    output logic signed [ResultWidth-1:0] product_o
);

  localparam int unsigned HighWidth = BWidth - SplitWidth;
  localparam int unsigned ProductWidth = AWidth + BWidth;

  logic signed [ AWidth+SplitWidth:0] low;
  logic signed [AWidth+HighWidth-1:0] high;

  // Partial products
  always_ff @(posedge clk_i) begin
    low  <= a_i * $signed({1'b0, b_i[SplitWidth-1:0]});
    high <= a_i * $signed(b_i[BWidth-1:SplitWidth]);
  end

  // Sum
  always_ff @(posedge clk_i) begin
    product_o <= ResultWidth'(((ProductWidth'(high) <<< SplitWidth) + ProductWidth'(low)) >>> ResultLsb);
  end

endmodule
