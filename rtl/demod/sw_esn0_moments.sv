// Decision-directed moments for the Es/N0 estimate, taken over the decision rails from the
// symbol where frame sync reports the UW, or from later in the recover gear for a burst without
// the preamble estimate. Each average starts as a plain mean (shift by the leading one of the
// count) and becomes a running average over 256 symbols. A third moment detects the cross-rail
// ISI that a carrier offset leaves after the channelizer's matched filter, so the estimate can
// take its power out of the noise.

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
    input  logic                         loaded_i,
    output logic [ MomentCountWidth-1:0] count_o,
    output logic [   MomentAbsWidth-1:0] abs_o,
    output logic [MomentSquareWidth-1:0] square_o,

    input  logic                                 previous_sign_q_i,
    input  logic signed [       FreqWidth-1:0] coarse_freq_i,
    input  logic signed [       FreqWidth-1:0] freq_i,
    input  logic signed [MomentCrossWidth-1:0] cross_i,
    output logic signed [MomentCrossWidth-1:0] cross_o,
    output logic        [MomentSquareWidth-1:0] isi_o
);

  localparam int unsigned AbsFraction = MomentAbsWidth - RailSumWidth;
  localparam int unsigned SquareFraction = MomentSquareWidth - SquareWidth;
  localparam int unsigned ProductWidth = 2 * InterpWidth;
  localparam logic [MomentCountWidth-1:0] CountMax = MomentCountWidth'(2 ** MomentShiftMax);
  // A burst that missed the preamble estimate restarts its averages 48 symbols after the UW,
  // because the entry gear and the first symbols of the recover gear, whose integrator starts
  // there, still turn the phase by a few degrees. At high Es/N0 that reads as noise.
  localparam int unsigned LateMomentStart = EntryGearSymbols + 16;

  logic [3:0] valid;
  logic valid_square;
  logic [InterpWidth-1:0] magnitude_i;
  logic [InterpWidth-1:0] magnitude_q;
  logic [RailSumWidth-1:0] level[2];
  logic [MomentCountWidth-1:0] count[2];
  logic [MomentCountWidth-1:0] position;
  logic [3:0] shift;
  logic [SquareWidth-1:0] power;
  logic signed [MomentAbsWidth+1:0] abs_difference;
  logic signed [MomentSquareWidth+1:0] square_difference;
  logic signed [ProductWidth-1:0] square_i_rail;
  logic signed [ProductWidth-1:0] square_q_rail;

  // A carrier offset of f cycles per symbol ahead of the channelizer's matched filter puts
  // c (b(k) - b(k-1)) A onto I(tau), with c = -f, and further terms that bring the ISI power of
  // each rail to 3.6 f^2 A^2 for the root-raised-cosine (0.35) pulse. The cross moment, the
  // average of (I(tau) - a(k) A) (b(k) - b(k-1)) / 2, measures c A. It is too noisy to square,
  // so it only confirms that the ISI is there, and the power comes from f. With the offset
  // applied after the matched filter the moment stays near zero and nothing is taken off.
  localparam int unsigned CrossWidth = InterpWidth + 1 + AbsFraction;
  localparam int unsigned OffsetShift = FreqWidth - 14;
  localparam int unsigned OffsetWidth = FreqWidth - OffsetShift;
  localparam int unsigned OffsetProductWidth = OffsetWidth + 1 + LevelWidth;
  localparam int unsigned GateShift = 12;
  localparam int unsigned IsiShift = 16;
  localparam int unsigned IsiRootWidth = OffsetProductWidth - IsiShift + 2;

  logic signed [InterpWidth:0] rail_level;
  logic signed [InterpWidth:0] cross_term[2];
  logic signed [CrossWidth+1:0] cross_difference;
  logic signed [FreqWidth-1:0] total_freq;
  logic [OffsetWidth-1:0] offset;
  logic [CrossWidth-1:0] cross_magnitude;
  logic cross_agrees;
  logic signed [OffsetProductWidth-1:0] offset_product;
  logic [IsiRootWidth-1:0] isi_root;
  logic signed [2*IsiRootWidth:0] isi_square;

  function automatic logic [InterpWidth-1:0] magnitude(input logic signed [InterpWidth-1:0] value);
    return value[InterpWidth-1] ? InterpWidth'(-value) : InterpWidth'(value);
  endfunction

  // The decision comes off I(tau) first, because the symbol itself would swamp the small
  // correlation with the Q rail in any average of a few hundred symbols
  assign rail_level = $signed({1'b0, InterpWidth'(abs_i >> (AbsFraction + 1))});

  // Rails and the place in the average
  always_ff @(posedge clk_i) begin
    logic [MomentCountWidth-1:0] previous;
    logic signed [InterpWidth:0] residual;
    if (measure.valid) begin
      magnitude_i <= magnitude(measure.interp[1].i);
      residual = (InterpWidth + 1)'(measure.interp[1].i) -
          (measure.interp[1].i[InterpWidth-1] ? -rail_level : rail_level);
      if (!uw_seen_i || (previous_sign_q_i == measure.interp[3].q[InterpWidth-1])) begin
        cross_term[0] <= '0;
      end else if (measure.interp[3].q[InterpWidth-1]) begin
        cross_term[0] <= -residual;
      end else begin
        cross_term[0] <= residual;
      end
      magnitude_q <= magnitude(measure.interp[3].q);
      level[0] <= RailSumWidth'(magnitude(
          measure.interp[1].i
      )) + RailSumWidth'(magnitude(
          measure.interp[3].q
      ));
      previous = (uw_found_i && uw_seen_i) ? count_i : '0;
      if (!loaded_i && previous >= MomentCountWidth'(LateMomentStart) && previous != CountMax) begin
        position <= previous - MomentCountWidth'(LateMomentStart);
      end else begin
        position <= previous;
      end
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
    logic [5:0] msb;
    msb = leading_one(48'(position) + 48'd1);
    shift <= (msb > 6'(MomentShiftMax)) ? 4'(MomentShiftMax) : 4'(msb);
    level[1] <= level[0];
    cross_term[1] <= cross_term[0];
    count[1] <= count[0];
  end

  // Average update over three stages: differences, scaled steps, sums
  always_ff @(posedge clk_i) begin
    if (valid[2]) begin
      power <= SquareWidth'(square_i_rail + square_q_rail);
      abs_difference <= $signed({2'b0, level[1], AbsFraction'(0)}) - $signed({2'b0, abs_i});
      cross_difference <= ((CrossWidth + 2)'(cross_term[1]) <<< AbsFraction) -
          (CrossWidth + 2)'(cross_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid[3]) begin
      square_difference <= $signed({2'b0, power, SquareFraction'(0)}) - $signed({2'b0, square_i});
      count_o <= uw_found_i ? count[1] : '0;
      abs_o <= uw_found_i ? MomentAbsWidth'($signed(
          {2'b0, abs_i}
      ) + (abs_difference >>> shift)) : '0;
      cross_o <= uw_found_i ? MomentCrossWidth'((CrossWidth + 2)'(cross_i) +
                                               (cross_difference >>> shift)) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_square) begin
      square_o <= uw_found_i ?
          MomentSquareWidth'($signed({2'b0, square_i}) + (square_difference >>> shift)) : '0;
    end
  end

  // ISI power from the offset, once the cross moment has the sign of c and half its size
  always_ff @(posedge clk_i) begin
    total_freq <= coarse_freq_i + freq_i;
  end

  always_ff @(posedge clk_i) begin
    if (measure.valid) begin
      offset <= OffsetWidth'((total_freq[FreqWidth-1] ? -total_freq : total_freq) >> OffsetShift);
      cross_magnitude <= cross_i[MomentCrossWidth-1] ? CrossWidth'(-cross_i) : CrossWidth'(cross_i);
      cross_agrees <= (cross_i != '0) && (cross_i[MomentCrossWidth-1] != total_freq[FreqWidth-1]);
    end
  end

  // |f| 2^14 times 32 A, with A from the a1 moment because the offset costs the data symbols
  // 0.4 dB more than the constant preamble
  sw_multiplier #(
      .AWidth(OffsetWidth + 1),
      .BWidth(LevelWidth),
      .BSigned(1'b0)
  ) u_offset_level (
      .clk_i    (clk_i),
      .a_i      ($signed({1'b0, offset})),
      .b_i      (LevelWidth'(abs_i >> (MomentAbsWidth - LevelWidth))),
      .product_o(offset_product)
  );

  // sqrt(7.2) is taken as 2 + 1/2 + 1/8 + 1/16
  always_ff @(posedge clk_i) begin
    logic [IsiRootWidth-1:0] root;
    if (valid[2]) begin
      root = IsiRootWidth'(offset_product >>> IsiShift);
      if (cross_agrees && (CrossWidth'(offset_product >>> GateShift) < cross_magnitude)) begin
        isi_root <= (root << 1) + (root >> 1) + (root >> 3) + (root >> 4);
      end else begin
        isi_root <= '0;
      end
    end
  end

  sw_multiplier #(
      .AWidth(IsiRootWidth + 1),
      .BWidth(IsiRootWidth),
      .BSigned(1'b0)
  ) u_isi_square (
      .clk_i    (clk_i),
      .a_i      ($signed({1'b0, isi_root})),
      .b_i      (isi_root),
      .product_o(isi_square)
  );

  assign isi_o = MomentSquareWidth'(isi_square >>> 1);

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
