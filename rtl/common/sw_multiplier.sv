// Two-stage multiplier shared by every unit: a signed operand times a signed or unsigned one

module sw_multiplier #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 16,
    parameter bit BSigned = 1'b1,
    parameter int unsigned SplitWidth = BWidth / 2,
    parameter int unsigned ResultLsb = 0,
    parameter int unsigned ResultWidth = AWidth + BWidth
) (
    input  logic                          clk_i,
    input  logic signed [     AWidth-1:0] a_i,
    input  logic        [     BWidth-1:0] b_i,
    output logic signed [ResultWidth-1:0] product_o
);

  localparam int unsigned HighWidth = BWidth - SplitWidth;
  localparam int unsigned ProductWidth = AWidth + BWidth;

  // The high half of b carries its sign only when b is signed
  logic               high_sign;
  logic signed [HighWidth:0] high_operand;
  logic signed [SplitWidth:0] low_operand;

  assign high_sign = BSigned ? b_i[BWidth-1] : 1'b0;
  assign high_operand = $signed({high_sign, b_i[BWidth-1:SplitWidth]});
  assign low_operand = $signed({1'b0, b_i[SplitWidth-1:0]});

  logic signed [AWidth+HighWidth:0] high_product;
  logic signed [AWidth+SplitWidth:0] low_product;

  // Partial products
  always_ff @(posedge clk_i) begin
    high_product <= a_i * high_operand;
    low_product  <= a_i * low_operand;
  end

  // Sum
  always_ff @(posedge clk_i) begin
    product_o <= ResultWidth'(((ProductWidth'(high_product) <<< SplitWidth) +
                               ProductWidth'(low_product)) >>> ResultLsb);
  end

endmodule
