// Amplitude estimate and 4-bit soft decisions. The amplitude is the mean of
// |I(tau)| + |Q(tau+T/2)| over the first tracked symbols, which lie on the preamble, and is
// then held for the burst, except that a step of the carrier follow restarts it from the
// carrier the search holds on. The soft value maps the amplitude A of one rail to 4, using the
// amplitude's leading one for the shift and a 16-entry reciprocal table for its mantissa.

module sw_soft_quantizer
  import sw_pkg::*;
  import sw_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    sw_demod_measure_if.sink measure,

    input  logic  [      LevelWidth-1:0] amplitude_i,
    input  logic  [SymbolCountWidth-1:0] symbol_count_i,
    input  logic                         restart_i,
    input  logic  [      LevelWidth-1:0] restart_amplitude_i,
    output logic  [      LevelWidth-1:0] amplitude_o,
    output soft_t                        decision_o
);

  localparam int unsigned ReciprocalWidth = 11;
  localparam int unsigned MantissaWidth = 4;
  localparam int unsigned ProductWidth = InterpWidth + ReciprocalWidth + 1;
  localparam int unsigned MinMsb = MantissaWidth;
  localparam int signed SoftMax = 7;

  // 2^15 / (16.5 + k)
  localparam logic [ReciprocalWidth-1:0] Reciprocal[2**MantissaWidth] = '{
      11'd1986,
      11'd1872,
      11'd1771,
      11'd1680,
      11'd1598,
      11'd1524,
      11'd1456,
      11'd1394,
      11'd1337,
      11'd1285,
      11'd1237,
      11'd1192,
      11'd1150,
      11'd1111,
      11'd1074,
      11'd1040
  };

  logic [3:0] valid;
  logic [InterpWidth-1:0] magnitude_i;
  logic [InterpWidth-1:0] magnitude_q;
  logic [ReciprocalWidth-1:0] reciprocal;
  logic [5:0] level_msb[3];
  logic [2:0] negative_i;
  logic [2:0] negative_q;
  logic signed [ProductWidth-1:0] product_i;
  logic signed [ProductWidth-1:0] product_q;
  logic [ProductWidth-1:0] rounded_i;
  logic [ProductWidth-1:0] rounded_q;
  logic [5:0] round_msb;
  logic [1:0] round_negative;
  logic [RailSumWidth-1:0] level;
  logic [2:0] level_shift;
  logic level_hold;
  logic signed [LevelWidth+1:0] level_difference;
  function automatic logic [InterpWidth-1:0] magnitude(input logic signed [InterpWidth-1:0] value);
    return value[InterpWidth-1] ? InterpWidth'(-value) : InterpWidth'(value);
  endfunction

  // Rails, shift and reciprocal
  always_ff @(posedge clk_i) begin
    logic [5:0] msb;
    if (measure.valid) begin
      magnitude_i   <= magnitude(measure.interp[1].i);
      magnitude_q   <= magnitude(measure.interp[3].q);
      negative_i[0] <= measure.interp[1].i[InterpWidth-1];
      negative_q[0] <= measure.interp[3].q[InterpWidth-1];
      msb = leading_one(48'(amplitude_i));
      if (msb < 6'(MinMsb)) begin
        msb = 6'(MinMsb);
      end
      reciprocal   <= Reciprocal[MantissaWidth'(amplitude_i>>(msb-6'(MinMsb)))];
      level_msb[0] <= msb;
    end
  end

  // Amplitude average, with a growing window until it holds
  always_ff @(posedge clk_i) begin
    logic [5:0] msb;
    if (measure.valid) begin
      level <= RailSumWidth'(magnitude(
          measure.interp[1].i
      )) + RailSumWidth'(magnitude(
          measure.interp[3].q
      ));
      msb = leading_one(48'(symbol_count_i) + 48'd1);
      level_shift <= (msb > 6'(AmplitudeShiftMax)) ? 3'(AmplitudeShiftMax) : 3'(msb);
      level_hold  <= (symbol_count_i >= SymbolCountWidth'(AmplitudeSymbols));
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid[0]) begin
      level_difference <= $signed({2'b0, level, (LevelWidth - RailSumWidth)'(0)}) -
          $signed({2'b0, amplitude_i});
    end
  end

  // The follow's restart comes two cycles after the average, on the same symbol
  always_ff @(posedge clk_i) begin
    if (valid[1]) begin
      amplitude_o <= level_hold ? amplitude_i :
          LevelWidth'($signed({2'b0, amplitude_i}) + (level_difference >>> level_shift));
    end else if (valid[3] && restart_i) begin
      amplitude_o <= restart_amplitude_i;
    end
  end

  sw_multiplier #(
      .AWidth(InterpWidth + 1),
      .BWidth(ReciprocalWidth),
      .BSigned(1'b0)
  ) u_product_i (
      .clk_i    (clk_i),
      .a_i      ($signed({1'b0, magnitude_i})),
      .b_i      (reciprocal),
      .product_o(product_i)
  );

  sw_multiplier #(
      .AWidth(InterpWidth + 1),
      .BWidth(ReciprocalWidth),
      .BSigned(1'b0)
  ) u_product_q (
      .clk_i    (clk_i),
      .a_i      ($signed({1'b0, magnitude_q})),
      .b_i      (reciprocal),
      .product_o(product_q)
  );

  always_ff @(posedge clk_i) begin
    negative_i[2:1] <= negative_i[1:0];
    negative_q[2:1] <= negative_q[1:0];
    level_msb[1] <= level_msb[0];
    level_msb[2] <= level_msb[1];
  end

  // Round, then shift, limit to 7 and restore the sign
  always_ff @(posedge clk_i) begin
    if (valid[2]) begin
      rounded_i <= ProductWidth'(product_i) + (ProductWidth'(1) << (level_msb[2] + 6'd3));
      rounded_q <= ProductWidth'(product_q) + (ProductWidth'(1) << (level_msb[2] + 6'd3));
      round_msb <= level_msb[2];
      round_negative <= {negative_q[2], negative_i[2]};
    end
  end

  function automatic logic signed [SoftWidth-1:0] soften(
      input logic [ProductWidth-1:0] rounded, input logic [5:0] msb, input logic negative);
    logic [ProductWidth-1:0] shifted;
    logic [SoftWidth-1:0] value;
    shifted = rounded >> (msb + 6'd4);
    value   = (shifted > ProductWidth'(SoftMax)) ? SoftWidth'(SoftMax) : SoftWidth'(shifted);
    return negative ? -value : value;
  endfunction

  always_ff @(posedge clk_i) begin
    if (valid[3]) begin
      decision_o.i <= soften(rounded_i, round_msb, round_negative[0]);
      decision_o.q <= soften(rounded_q, round_msb, round_negative[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid <= '0;
    end else begin
      valid <= {valid[2:0], measure.valid};
    end
  end

endmodule
