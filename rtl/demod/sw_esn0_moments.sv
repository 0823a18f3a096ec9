// Decision-directed moments for the Es/N0 estimate in two sets, plain ones on the decision rails
// as they come and equalized ones on the samples of four symbols earlier, after a twelve-tap LMS
// equalizer has taken the other rail's chips and the own rail's neighbours off them. Every
// average starts at the UW, or later for a burst without the preamble estimate, as a plain mean
// (shift by the leading one of the count) and becomes a running average over 256 symbols. The
// equalizer acts and learns only while the lock detector's decision activity stands at its gate,
// because on a constant payload the regressors repeat the symbol itself and the taps would drift.
// The taps start on the first symbol after the UW from the ISI weights that the loop frequency
// predicts, scaled by the amplitude.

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
    input  logic [   MomentAbsWidth-1:0] equalized_abs_i,
    input  logic [MomentSquareWidth-1:0] equalized_square_i,
    input  logic [MomentSquareWidth-1:0] isi_i,
    input  logic                         uw_found_i,
    input  logic                         uw_seen_i,
    input  logic                         loaded_i,
    input  logic [LockActivityWidth-1:0] activity_i,
    input  logic [       LevelWidth-1:0] amplitude_i,
    input  logic [ OffsetIndexWidth-1:0] offset_index_i,
    input  logic                         offset_negative_i,
    output logic [ MomentCountWidth-1:0] count_o,
    output logic [   MomentAbsWidth-1:0] abs_o,
    output logic [MomentSquareWidth-1:0] square_o,
    output logic [   MomentAbsWidth-1:0] equalized_abs_o,
    output logic [MomentSquareWidth-1:0] equalized_square_o,
    output logic [MomentSquareWidth-1:0] isi_o,

    input  cplx_t       [ EqualizerDelay-1:0] delayed_i,
    input  logic        [ EqualizerDelay-2:0] past_sign_i_i,
    input  logic        [ EqualizerDelay-1:0] past_sign_q_i,
    input  tap_t        [  EqualizerTaps-1:0] taps_i,
    input  logic signed [PredictionWidth-1:0] prediction_i_i,
    input  logic signed [PredictionWidth-1:0] prediction_q_i,
    output cplx_t       [ EqualizerDelay-1:0] delayed_o,
    output logic        [ EqualizerDelay-2:0] past_sign_i_o,
    output logic        [ EqualizerDelay-1:0] past_sign_q_o,
    output tap_t        [  EqualizerTaps-1:0] taps_o
);

  localparam int unsigned AbsFraction = MomentAbsWidth - RailSumWidth;
  localparam int unsigned SquareFraction = MomentSquareWidth - SquareWidth;
  localparam int unsigned ProductWidth = 2 * InterpWidth;
  localparam int unsigned ResidualWidth = InterpWidth + 1;
  localparam int unsigned LmsStepWidth = ResidualWidth + 1;
  localparam logic [MomentCountWidth-1:0] CountMax = MomentCountWidth'(2 ** MomentShiftMax);
  localparam logic [3:0] TapShiftMax = 4'(MomentShiftMax + 1);
  // A burst that missed the preamble estimate restarts its averages on the sample 48 symbols
  // after the UW, because the entry gear and the first symbols of the recover gear, whose
  // integrator starts there, still turn the phase by a few degrees. The taps go on learning.
  localparam int unsigned LateMomentStart = EntryGearSymbols + 16;
  localparam int unsigned OffsetEntries = 2 ** OffsetIndexWidth;
  localparam int unsigned SeedTerms = 6;
  localparam int unsigned SeedWidth = 8;
  localparam int unsigned SeedFraction = 10;
  localparam int unsigned SeedProductWidth = SeedWidth + LevelWidth;
  localparam int unsigned SeedShift = SeedFraction + LevelWidth - RailSumWidth - TapFraction;

  // ISI weights of the other rail's chips 0.5, 1.5, 2.5 and 3.5 symbols before the sample and
  // of the own rail's symbols 1 and 2 away, in 2^-10 of the amplitude for a positive offset.
  // Written by gen_esn0_tables.py.
  localparam logic signed [SeedWidth-1:0] SeedTable[OffsetEntries][SeedTerms] = '{
      '{SeedWidth'(2), SeedWidth'(-2), SeedWidth'(1),
        SeedWidth'(0), SeedWidth'(0), SeedWidth'(0)},
      '{SeedWidth'(6), SeedWidth'(-5), SeedWidth'(3),
        SeedWidth'(-1), SeedWidth'(0), SeedWidth'(0)},
      '{SeedWidth'(10), SeedWidth'(-8), SeedWidth'(4),
        SeedWidth'(-2), SeedWidth'(1), SeedWidth'(0)},
      '{SeedWidth'(14), SeedWidth'(-11), SeedWidth'(6),
        SeedWidth'(-2), SeedWidth'(1), SeedWidth'(-1)},
      '{SeedWidth'(17), SeedWidth'(-14), SeedWidth'(8),
        SeedWidth'(-3), SeedWidth'(2), SeedWidth'(-1)},
      '{SeedWidth'(21), SeedWidth'(-17), SeedWidth'(10),
        SeedWidth'(-3), SeedWidth'(3), SeedWidth'(-1)},
      '{SeedWidth'(25), SeedWidth'(-20), SeedWidth'(11),
        SeedWidth'(-4), SeedWidth'(4), SeedWidth'(-2)},
      '{SeedWidth'(29), SeedWidth'(-23), SeedWidth'(13),
        SeedWidth'(-4), SeedWidth'(5), SeedWidth'(-2)},
      '{SeedWidth'(33), SeedWidth'(-25), SeedWidth'(14),
        SeedWidth'(-5), SeedWidth'(6), SeedWidth'(-3)},
      '{SeedWidth'(37), SeedWidth'(-28), SeedWidth'(16),
        SeedWidth'(-5), SeedWidth'(7), SeedWidth'(-3)},
      '{SeedWidth'(41), SeedWidth'(-31), SeedWidth'(17),
        SeedWidth'(-6), SeedWidth'(9), SeedWidth'(-4)},
      '{SeedWidth'(45), SeedWidth'(-34), SeedWidth'(19),
        SeedWidth'(-6), SeedWidth'(11), SeedWidth'(-5)},
      '{SeedWidth'(48), SeedWidth'(-36), SeedWidth'(20),
        SeedWidth'(-7), SeedWidth'(12), SeedWidth'(-6)},
      '{SeedWidth'(52), SeedWidth'(-39), SeedWidth'(21),
        SeedWidth'(-7), SeedWidth'(14), SeedWidth'(-6)},
      '{SeedWidth'(56), SeedWidth'(-41), SeedWidth'(22),
        SeedWidth'(-8), SeedWidth'(16), SeedWidth'(-7)},
      '{SeedWidth'(60), SeedWidth'(-43), SeedWidth'(22),
        SeedWidth'(-8), SeedWidth'(18), SeedWidth'(-7)},
      '{SeedWidth'(63), SeedWidth'(-45), SeedWidth'(23),
        SeedWidth'(-8), SeedWidth'(20), SeedWidth'(-8)},
      '{SeedWidth'(67), SeedWidth'(-47), SeedWidth'(24),
        SeedWidth'(-8), SeedWidth'(22), SeedWidth'(-8)},
      '{SeedWidth'(71), SeedWidth'(-49), SeedWidth'(24),
        SeedWidth'(-8), SeedWidth'(24), SeedWidth'(-9)},
      '{SeedWidth'(74), SeedWidth'(-51), SeedWidth'(24),
        SeedWidth'(-8), SeedWidth'(26), SeedWidth'(-9)},
      '{SeedWidth'(78), SeedWidth'(-53), SeedWidth'(24),
        SeedWidth'(-8), SeedWidth'(28), SeedWidth'(-9)},
      '{SeedWidth'(82), SeedWidth'(-54), SeedWidth'(24),
        SeedWidth'(-8), SeedWidth'(30), SeedWidth'(-9)},
      '{SeedWidth'(85), SeedWidth'(-55), SeedWidth'(23),
        SeedWidth'(-8), SeedWidth'(32), SeedWidth'(-9)},
      '{SeedWidth'(89), SeedWidth'(-56), SeedWidth'(23),
        SeedWidth'(-8), SeedWidth'(33), SeedWidth'(-9)},
      '{SeedWidth'(92), SeedWidth'(-57), SeedWidth'(22),
        SeedWidth'(-7), SeedWidth'(35), SeedWidth'(-8)},
      '{SeedWidth'(96), SeedWidth'(-57), SeedWidth'(21),
        SeedWidth'(-7), SeedWidth'(37), SeedWidth'(-8)},
      '{SeedWidth'(99), SeedWidth'(-58), SeedWidth'(20),
        SeedWidth'(-6), SeedWidth'(39), SeedWidth'(-7)},
      '{SeedWidth'(102), SeedWidth'(-58), SeedWidth'(19),
        SeedWidth'(-6), SeedWidth'(40), SeedWidth'(-6)},
      '{SeedWidth'(106), SeedWidth'(-58), SeedWidth'(18),
        SeedWidth'(-5), SeedWidth'(42), SeedWidth'(-5)},
      '{SeedWidth'(109), SeedWidth'(-58), SeedWidth'(17),
        SeedWidth'(-4), SeedWidth'(43), SeedWidth'(-4)},
      '{SeedWidth'(112), SeedWidth'(-57), SeedWidth'(16),
        SeedWidth'(-4), SeedWidth'(44), SeedWidth'(-2)},
      '{SeedWidth'(116), SeedWidth'(-57), SeedWidth'(14),
        SeedWidth'(-3), SeedWidth'(45), SeedWidth'(-1)}
  };

  logic [3:0] valid;
  logic valid_square;
  logic update;
  logic [1:0] learn;
  logic signed [InterpWidth-1:0] equalized_i;
  logic signed [InterpWidth-1:0] equalized_q;
  logic signed [InterpWidth-1:0] isi_rail_i;
  logic signed [InterpWidth-1:0] isi_rail_q;
  logic [EqualizerTaps-1:0] signs_i;
  logic [EqualizerTaps-1:0] signs_q;
  logic signed [InterpWidth-1:0] raw_i;
  logic signed [InterpWidth-1:0] raw_q;
  logic [RailSumWidth-1:0] raw_level;
  logic [MomentCountWidth-1:0] raw_position;
  logic [3:0] raw_shift;
  logic [SquareWidth-1:0] raw_power;
  logic signed [MomentAbsWidth+1:0] raw_abs_difference;
  logic signed [MomentSquareWidth+1:0] raw_square_difference;
  logic signed [ProductWidth-1:0] raw_square_i_rail;
  logic signed [ProductWidth-1:0] raw_square_q_rail;
  logic [RailSumWidth-1:0] level;
  logic signed [ResidualWidth-1:0] error_i;
  logic signed [ResidualWidth-1:0] error_q;
  logic signed [LmsStepWidth-1:0] step_sum;
  logic signed [LmsStepWidth-1:0] step_difference;
  logic [MomentCountWidth-1:0] count[2];
  logic [MomentCountWidth-1:0] position;
  logic [MomentCountWidth-1:0] tap_position;
  logic [3:0] shift;
  logic [3:0] tap_shift;
  logic [SquareWidth-1:0] power;
  logic [SquareWidth-1:0] isi_power;
  logic signed [MomentAbsWidth+1:0] abs_difference;
  logic signed [MomentSquareWidth+1:0] square_difference;
  logic signed [MomentSquareWidth+1:0] isi_difference;
  logic signed [ProductWidth-1:0] square_i_rail;
  logic signed [ProductWidth-1:0] square_q_rail;
  logic signed [ProductWidth-1:0] isi_i_rail;
  logic signed [ProductWidth-1:0] isi_q_rail;
  logic signed [InterpWidth:0] rail_level;
  logic signed [SeedWidth-1:0] seed_term[SeedTerms];
  logic [LevelWidth-1:0] seed_amplitude;
  logic signed [SeedProductWidth-1:0] seed_product[SeedTerms];
  tap_t seed_taps[EqualizerTaps];

  localparam logic signed [PredictionWidth+1:0] Largest = 2 ** (InterpWidth - 1) - 1;

  function automatic logic signed [InterpWidth-1:0] saturate(
      input logic signed [PredictionWidth+1:0] value);
    if (value > Largest) return InterpWidth'(Largest);
    if (value < -Largest) return InterpWidth'(-Largest);
    return InterpWidth'(value);
  endfunction

  // minuend - first - second, or + second when flip is set, over one carry chain. The three
  // operands arrive together at the ports, so the sum of ~minuend, first and second goes through
  // a carry-save step and is complemented at the end.
  function automatic logic signed [PredictionWidth+1:0] subtract_pair(
      input logic signed [PredictionWidth+1:0] minuend,
      input logic signed [PredictionWidth+1:0] first,
      input logic signed [PredictionWidth+1:0] second,
      input logic flip);
    logic [PredictionWidth+1:0] operand;
    logic [PredictionWidth+1:0] sum;
    logic [PredictionWidth:0] carry;
    operand = flip ? ~second : second;
    sum = ~minuend ^ first ^ operand;
    carry = (~minuend[PredictionWidth:0] & first[PredictionWidth:0]) |
        (~minuend[PredictionWidth:0] & operand[PredictionWidth:0]) |
        (first[PredictionWidth:0] & operand[PredictionWidth:0]);
    return ~(sum + {carry, flip});
  endfunction

  function automatic logic [InterpWidth-1:0] magnitude(input logic signed [InterpWidth-1:0] value);
    return value[InterpWidth-1] ? InterpWidth'(-value) : InterpWidth'(value);
  endfunction

  assign rail_level = $signed({1'b0, InterpWidth'(equalized_abs_i >> (AbsFraction + 1))});

  // Equalized samples and the place in the averages. The Q rail's last tap weighs the present
  // I decision.
  always_ff @(posedge clk_i) begin
    logic [MomentCountWidth-1:0] previous;
    logic [MomentCountWidth-1:0] sample;
    logic last_negative;
    logic [2*EqualizerTaps-1:0] signs;
    logic signed [PredictionWidth+1:0] last_term;
    logic active;
    logic signed [PredictionWidth+1:0] prediction_i;
    logic signed [PredictionWidth+1:0] prediction_q;
    logic signed [PredictionWidth+1:0] difference_i;
    logic signed [PredictionWidth+1:0] difference_q;
    if (measure.valid) begin
      last_negative = !measure.interp[1].i[InterpWidth-1];
      active = !uw_seen_i || (activity_i >= LockActivityWidth'(LockActivityGate));
      prediction_i = active ? (PredictionWidth + 2)'(prediction_i_i) : '0;
      prediction_q = active ? (PredictionWidth + 2)'(prediction_q_i) : '0;
      last_term = active ? (PredictionWidth + 2)'(taps_i[CrossTaps-1] >>> TapFraction) : '0;
      difference_i = (PredictionWidth + 2)'(delayed_i[EqualizerDelay-1].i) - prediction_i;
      difference_q = subtract_pair((PredictionWidth + 2)'(delayed_i[EqualizerDelay-1].q),
                                   prediction_q, last_term, last_negative);
      equalized_i <= saturate(difference_i);
      equalized_q <= saturate(difference_q);
      isi_rail_i  <= saturate(prediction_i);
      isi_rail_q  <= saturate(subtract_pair(prediction_q, '0, last_term, !last_negative));
      signs = regressor_signs(delayed_i, past_sign_i_i, past_sign_q_i);
      signs_i <= signs[EqualizerTaps-1:0];
      signs_q <= signs[2*EqualizerTaps-1:EqualizerTaps] |
          (EqualizerTaps'(last_negative) << (CrossTaps - 1));
      delayed_o <= {delayed_i[EqualizerDelay-2:0], {measure.interp[3].q, measure.interp[1].i}};
      raw_i <= measure.interp[1].i;
      raw_q <= measure.interp[3].q;
      raw_level <= RailSumWidth'(magnitude(
          measure.interp[1].i
      )) + RailSumWidth'(magnitude(
          measure.interp[3].q
      ));

      previous = (uw_found_i && uw_seen_i) ? count_i : '0;
      sample   = previous - MomentCountWidth'(EqualizerDelay);
      update <= previous >= MomentCountWidth'(EqualizerDelay);
      learn[0] <= active && previous > MomentCountWidth'(EqualizerDelay);
      raw_position <= (!loaded_i && previous >= MomentCountWidth'(LateMomentStart) &&
                       previous != CountMax) ? previous - MomentCountWidth'(LateMomentStart) :
          previous;
      if (previous == CountMax) begin
        position <= CountMax;
        tap_position <= CountMax;
      end else begin
        position <= (!loaded_i && sample >= MomentCountWidth'(LateMomentStart)) ?
            sample - MomentCountWidth'(LateMomentStart) : sample;
        tap_position <= sample;
      end
      count[0] <= (previous == CountMax) ? CountMax : previous + 1'b1;
    end
  end

  // Tap seeds. The cross weights change sign with the offset, the own ones do not.
  always_ff @(posedge clk_i) begin
    if (measure.valid) begin
      for (int term = 0; term < SeedTerms; term++) begin
        if (term < CrossTaps / 2 && offset_negative_i) begin
          seed_term[term] <= -SeedTable[offset_index_i][term];
        end else begin
          seed_term[term] <= SeedTable[offset_index_i][term];
        end
      end
      seed_amplitude <= amplitude_i;
    end
  end

  for (genvar term = 0; term < SeedTerms; term++) begin : g_seed
    sw_multiplier #(
        .AWidth (SeedWidth),
        .BWidth (LevelWidth),
        .BSigned(1'b0)
    ) u_seed (
        .clk_i    (clk_i),
        .a_i      (seed_term[term]),
        .b_i      (seed_amplitude),
        .product_o(seed_product[term])
    );
  end

  // Taps 3 to 0 and 4 to 7 mirror each other with opposite signs, 9 and 10 share a weight, as do
  // 8 and 11
  always_comb begin
    for (int term = 0; term < CrossTaps / 2; term++) begin
      seed_taps[CrossTaps/2-1-term] = TapWidth'(seed_product[term] >>> SeedShift);
      seed_taps[CrossTaps/2+term] = -TapWidth'(seed_product[term] >>> SeedShift);
    end
    seed_taps[CrossTaps+1] = TapWidth'(seed_product[4] >>> SeedShift);
    seed_taps[CrossTaps+2] = TapWidth'(seed_product[4] >>> SeedShift);
    seed_taps[CrossTaps] = TapWidth'(seed_product[5] >>> SeedShift);
    seed_taps[CrossTaps+3] = TapWidth'(seed_product[5] >>> SeedShift);
  end

  // Equalized decisions, which the regressors of later samples use
  assign past_sign_i_o = {past_sign_i_i[EqualizerDelay-3:0], equalized_i[InterpWidth-1]};
  assign past_sign_q_o = {past_sign_q_i[EqualizerDelay-2:0], equalized_q[InterpWidth-1]};

  sw_multiplier #(
      .AWidth(InterpWidth),
      .BWidth(InterpWidth)
  ) u_raw_square_i (
      .clk_i    (clk_i),
      .a_i      (raw_i),
      .b_i      (raw_i),
      .product_o(raw_square_i_rail)
  );

  sw_multiplier #(
      .AWidth(InterpWidth),
      .BWidth(InterpWidth)
  ) u_raw_square_q (
      .clk_i    (clk_i),
      .a_i      (raw_q),
      .b_i      (raw_q),
      .product_o(raw_square_q_rail)
  );

  sw_multiplier #(
      .AWidth(InterpWidth),
      .BWidth(InterpWidth)
  ) u_square_i (
      .clk_i    (clk_i),
      .a_i      (equalized_i),
      .b_i      (equalized_i),
      .product_o(square_i_rail)
  );

  sw_multiplier #(
      .AWidth(InterpWidth),
      .BWidth(InterpWidth)
  ) u_square_q (
      .clk_i    (clk_i),
      .a_i      (equalized_q),
      .b_i      (equalized_q),
      .product_o(square_q_rail)
  );

  sw_multiplier #(
      .AWidth(InterpWidth),
      .BWidth(InterpWidth)
  ) u_isi_i (
      .clk_i    (clk_i),
      .a_i      (isi_rail_i),
      .b_i      (isi_rail_i),
      .product_o(isi_i_rail)
  );

  sw_multiplier #(
      .AWidth(InterpWidth),
      .BWidth(InterpWidth)
  ) u_isi_q (
      .clk_i    (clk_i),
      .a_i      (isi_rail_q),
      .b_i      (isi_rail_q),
      .product_o(isi_q_rail)
  );

  // Level, decision errors and shifts
  always_ff @(posedge clk_i) begin
    logic [5:0] msb;
    logic [5:0] tap_msb;
    if (valid[0]) begin
      level <= RailSumWidth'(magnitude(equalized_i)) + RailSumWidth'(magnitude(equalized_q));
      error_i <= ResidualWidth'(equalized_i) -
          ResidualWidth'(equalized_i[InterpWidth-1] ? -rail_level : rail_level);
      error_q <= ResidualWidth'(equalized_q) -
          ResidualWidth'(equalized_q[InterpWidth-1] ? -rail_level : rail_level);
      msb = leading_one(48'(raw_position) + 48'd1);
      raw_shift <= (msb > 6'(MomentShiftMax)) ? 4'(MomentShiftMax) : 4'(msb);
      msb = leading_one(48'(position) + 48'd1);
      shift <= (msb > 6'(MomentShiftMax)) ? 4'(MomentShiftMax) : 4'(msb);
      tap_msb = leading_one(48'(tap_position) + 48'd1) + 6'd1;
      tap_shift <= (tap_msb < 6'(TapShiftMin)) ? 4'(TapShiftMin) :
          (tap_msb > 6'(TapShiftMax)) ? TapShiftMax : 4'(tap_msb);
      learn[1] <= learn[0];
      count[1] <= count[0];
    end
  end

  // Both rails' errors combine into four possible steps
  always_ff @(posedge clk_i) begin
    if (valid[1]) begin
      step_sum <= LmsStepWidth'(error_i) + LmsStepWidth'(error_q);
      step_difference <= LmsStepWidth'(error_i) - LmsStepWidth'(error_q);
    end
  end

  // Tap update. A tap whose two regressors agree moves by the sum of the errors, otherwise by
  // their difference.
  always_ff @(posedge clk_i) begin
    logic signed [LmsStepWidth-1:0] step;
    if (valid[2]) begin
      for (int tap = 0; tap < EqualizerTaps; tap++) begin
        step = (signs_i[tap] == signs_q[tap]) ? step_sum : step_difference;
        if (signs_i[tap]) step = -step;
        if (!uw_found_i) begin
          taps_o[tap] <= '0;
        end else if (!uw_seen_i) begin
          taps_o[tap] <= seed_taps[tap];
        end else if (learn[1]) begin
          taps_o[tap] <= taps_i[tap] + TapWidth'(((LmsStepWidth + TapFraction)'(step) <<< TapFraction) >>>
                                                tap_shift);
        end else begin
          taps_o[tap] <= taps_i[tap];
        end
      end
    end
  end

  // Average update over three stages: differences, scaled steps, sums
  always_ff @(posedge clk_i) begin
    if (valid[2]) begin
      raw_power <= SquareWidth'(raw_square_i_rail + raw_square_q_rail);
      raw_abs_difference <= $signed({2'b0, raw_level, AbsFraction'(0)}) - $signed({2'b0, abs_i});
      power <= SquareWidth'(square_i_rail + square_q_rail);
      isi_power <= SquareWidth'(isi_i_rail + isi_q_rail);
      abs_difference <= $signed({2'b0, level, AbsFraction'(0)}) - $signed({2'b0, equalized_abs_i});
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid[3]) begin
      square_difference <= $signed(
          {2'b0, power, SquareFraction'(0)}
      ) - $signed(
          {2'b0, equalized_square_i}
      );
      isi_difference <= $signed({2'b0, isi_power, SquareFraction'(0)}) - $signed({2'b0, isi_i});
      raw_square_difference <= $signed(
          {2'b0, raw_power, SquareFraction'(0)}
      ) - $signed(
          {2'b0, square_i}
      );
      count_o <= uw_found_i ? count[1] : '0;
      abs_o <= uw_found_i ? MomentAbsWidth'($signed(
          {2'b0, abs_i}
      ) + (raw_abs_difference >>> raw_shift)) : '0;
      if (!uw_found_i) begin
        equalized_abs_o <= '0;
      end else if (update) begin
        equalized_abs_o <=
            MomentAbsWidth'($signed({2'b0, equalized_abs_i}) + (abs_difference >>> shift));
      end else begin
        equalized_abs_o <= equalized_abs_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_square) begin
      square_o <= uw_found_i ? MomentSquareWidth'($signed(
          {2'b0, square_i}
      ) + (raw_square_difference >>> raw_shift)) : '0;
      if (!uw_found_i) begin
        equalized_square_o <= '0;
        isi_o <= '0;
      end else if (update) begin
        equalized_square_o <= MomentSquareWidth'($signed(
            {2'b0, equalized_square_i}
        ) + (square_difference >>> shift));
        isi_o <= MomentSquareWidth'($signed({2'b0, isi_i}) + (isi_difference >>> shift));
      end else begin
        equalized_square_o <= equalized_square_i;
        isi_o <= isi_i;
      end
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
