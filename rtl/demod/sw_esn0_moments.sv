// Decision-directed moments for the Es/N0 estimate, taken over the decision rails from the
// symbol where frame sync reports the UW. Each average starts as a plain mean (shift by the
// leading one of the count) and becomes a running average over 256 symbols. The module also
// predicts the cross-rail ISI power that the carrier offset leaves after the channelizer's
// matched filter, so the estimate can take it out of the noise.

module sw_esn0_moments
  import sw_pkg::*;
  import sw_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    sw_demod_measure_if.sink measure,

    input  logic [ MomentCountWidth-1:0] count_i,
    input  logic [   MomentAbsWidth-1:0] abs_i,
    input  logic [MomentSquareWidth-1:0] square_i,
    input  logic                         uw_found_i,
    input  logic                         uw_seen_i,
    output logic [ MomentCountWidth-1:0] count_o,
    output logic [   MomentAbsWidth-1:0] abs_o,
    output logic [MomentSquareWidth-1:0] square_o,

    input  logic signed [       FreqWidth-1:0] coarse_freq_i,
    input  logic signed [       FreqWidth-1:0] freq_i,
    output logic        [MomentSquareWidth-1:0] isi_o
);

  localparam int unsigned AbsFraction = MomentAbsWidth - RailSumWidth;
  localparam int unsigned SquareFraction = MomentSquareWidth - SquareWidth;
  localparam int unsigned ProductWidth = 2 * InterpWidth;
  localparam logic [MomentCountWidth-1:0] CountMax = MomentCountWidth'(2 ** MomentShiftMax);

  logic [3:0] valid;
  logic valid_square;
  logic [InterpWidth-1:0] magnitude_i;
  logic [InterpWidth-1:0] magnitude_q;
  logic [RailSumWidth-1:0] level[2];
  logic [MomentCountWidth-1:0] count[2];
  logic [3:0] shift[2];
  logic [SquareWidth-1:0] power;
  logic signed [MomentAbsWidth+1:0] abs_difference;
  logic signed [MomentSquareWidth+1:0] square_difference;
  logic signed [ProductWidth-1:0] square_i_rail;
  logic signed [ProductWidth-1:0] square_q_rail;

  // The ISI power of each rail is 3.6 f^2 A^2 for an offset of f cycles per symbol ahead of the
  // root-raised-cosine (0.35) matched filter. With G = sqrt(7.2) |f| 2^14 x 32 A, the power of
  // both rails in the units of square_o is G^2 / 2^33. A comes from the a1 moment, not from the
  // preamble amplitude, because the offset costs the data symbols more than the constant
  // preamble (0.4 dB at the edge of the range).
  localparam int unsigned OffsetShift = FreqWidth - 14;
  localparam int unsigned OffsetWidth = FreqWidth - OffsetShift;
  localparam int unsigned ScaledOffsetWidth = OffsetWidth + 2;
  localparam int unsigned IsiProductWidth = ScaledOffsetWidth + 1 + LevelWidth;
  localparam int unsigned IsiShift = 16;
  localparam int unsigned IsiRootWidth = IsiProductWidth - IsiShift;

  logic signed [FreqWidth-1:0] total_freq;
  logic [ScaledOffsetWidth-1:0] scaled_offset;
  logic signed [IsiProductWidth-1:0] isi_root;
  logic signed [2*IsiRootWidth:0] isi_square;
  logic [IsiRootWidth-1:0] isi_root_high;

  function automatic logic [InterpWidth-1:0] magnitude(input logic signed [InterpWidth-1:0] value);
    return value[InterpWidth-1] ? InterpWidth'(-value) : InterpWidth'(value);
  endfunction

  // Rails and the averaging shift
  always_ff @(posedge clk_i) begin
    logic [MomentCountWidth-1:0] previous;
    logic [5:0] msb;
    if (measure.valid) begin
      magnitude_i <= magnitude(measure.interp[1].i);
      magnitude_q <= magnitude(measure.interp[3].q);
      level[0] <= RailSumWidth'(magnitude(
          measure.interp[1].i
      )) + RailSumWidth'(magnitude(
          measure.interp[3].q
      ));
      previous = (uw_found_i && uw_seen_i) ? count_i : '0;
      msb = leading_one(48'(previous) + 48'd1);
      shift[0] <= (msb > 6'(MomentShiftMax)) ? 4'(MomentShiftMax) : 4'(msb);
      count[0] <= (previous == CountMax) ? CountMax : previous + 1'b1;
    end
  end

  sw_multiplier #(
      .AWidth(InterpWidth),
      .BWidth(InterpWidth),
      .BSigned(1'b0)
  ) u_square_i (
      .clk_i    (clk_i),
      .a_i      ($signed(magnitude_i)),
      .b_i      (magnitude_i),
      .product_o(square_i_rail)
  );

  sw_multiplier #(
      .AWidth(InterpWidth),
      .BWidth(InterpWidth),
      .BSigned(1'b0)
  ) u_square_q (
      .clk_i    (clk_i),
      .a_i      ($signed(magnitude_q)),
      .b_i      (magnitude_q),
      .product_o(square_q_rail)
  );

  always_ff @(posedge clk_i) begin
    level[1] <= level[0];
    shift[1] <= shift[0];
    count[1] <= count[0];
  end

  // Average update over three stages: differences, scaled steps, sums
  always_ff @(posedge clk_i) begin
    if (valid[2]) begin
      power <= SquareWidth'(square_i_rail + square_q_rail);
      abs_difference <= $signed({2'b0, level[1], AbsFraction'(0)}) - $signed({2'b0, abs_i});
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid[3]) begin
      square_difference <= $signed({2'b0, power, SquareFraction'(0)}) - $signed({2'b0, square_i});
      count_o <= uw_found_i ? count[1] : '0;
      abs_o <= uw_found_i ? MomentAbsWidth'($signed(
          {2'b0, abs_i}
      ) + (abs_difference >>> shift[1])) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_square) begin
      square_o <= uw_found_i ?
          MomentSquareWidth'($signed({2'b0, square_i}) + (square_difference >>> shift[1])) : '0;
    end
  end

  // ISI power from the total carrier offset and the amplitude
  always_ff @(posedge clk_i) begin
    total_freq <= coarse_freq_i + freq_i;
  end

  // sqrt(7.2) is taken as 2 + 1/2 + 1/8 + 1/16
  always_ff @(posedge clk_i) begin
    logic [OffsetWidth-1:0] offset;
    if (measure.valid) begin
      offset = OffsetWidth'((total_freq[FreqWidth-1] ? -total_freq : total_freq) >> OffsetShift);
      scaled_offset <= (ScaledOffsetWidth'(offset) << 1) + ScaledOffsetWidth'(offset >> 1) +
          ScaledOffsetWidth'(offset >> 3) + ScaledOffsetWidth'(offset >> 4);
    end
  end

  sw_multiplier #(
      .AWidth(ScaledOffsetWidth + 1),
      .BWidth(LevelWidth),
      .BSigned(1'b0)
  ) u_isi_root (
      .clk_i    (clk_i),
      .a_i      ($signed({1'b0, scaled_offset})),
      .b_i      (LevelWidth'(abs_i >> (MomentAbsWidth - LevelWidth))),
      .product_o(isi_root)
  );

  assign isi_root_high = IsiRootWidth'(isi_root >>> IsiShift);

  sw_multiplier #(
      .AWidth(IsiRootWidth + 1),
      .BWidth(IsiRootWidth),
      .BSigned(1'b0)
  ) u_isi_square (
      .clk_i    (clk_i),
      .a_i      ($signed({1'b0, isi_root_high})),
      .b_i      (isi_root_high),
      .product_o(isi_square)
  );

  always_ff @(posedge clk_i) begin
    if (valid_square) begin
      isi_o <= MomentSquareWidth'(isi_square >>> 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid <= '0;
      valid_square <= 1'b0;
    end else begin
      valid_square <= valid[3];
      valid <= {valid[2:0], measure.valid};
    end
  end

endmodule
