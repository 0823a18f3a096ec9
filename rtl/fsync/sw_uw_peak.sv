// UW peak decision. The strongest of the eight metrics of a visit becomes the channel's
// candidate, and the candidate of the previous visit is confirmed when it clears the
// threshold and the current visit is weaker. A confirmed peak is refined by a parabola over
// its phase and the two neighbouring phases, taken on the real part of each neighbour's complex
// metric against the candidate's own so that a residual carrier angle does not move it. The
// candidate's angle comes from a small CORDIC and goes to the carrier phase preset.

module sw_uw_peak
  import sw_pkg::*;
  import sw_demod_pkg::PhaseWidth;
  import sw_fsync_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Metrics of this visit, the metric history and the previous candidate, all at t = 7
    input logic                                    metrics_valid_i,
    input metric_t                                 metric_symbol_i [NumPhases],
    input metric_t                                 metric_half_i   [NumPhases],
    input metric_t       [SymbolHistory-1:0]       symbol_history_i,
    input metric_t       [  HalfHistory-1:0]       half_history_i,
    input logic          [              1:0]       peak_phase_i,
    input logic                                    peak_half_i,
    input logic                                    peak_negative_i,

    // First-half metrics of this visit and of the previous candidate, at t = 7
    input metric_t                                 first_symbol_i  [NumPhases],
    input metric_t                                 first_half_i    [NumPhases],
    input metric_t                                 first_m_i,
    input metric_t                                 first_y_i,
    input metric_t       [ FirstHistory-1:0]       first_history_i,

    // Previous candidate, at t = 9
    input logic                      decide_i,
    input logic [MagnitudeWidth-1:0] threshold_i,
    input logic [MagnitudeWidth-1:0] peak_magnitude_i,

    // This visit as the next candidate, from t = 9
    output logic [MagnitudeWidth-1:0] best_magnitude_o,
    output logic [               1:0] best_phase_o,
    output logic                      best_half_o,
    output logic                      best_negative_o,
    output metric_t                   best_first_m_o,
    output metric_t                   best_first_y_o,

    // Confirmation from t = 10, fine offset in 1/256 sample from t = 19, angle from t = 20
    output logic                          confirm_o,
    output logic signed [ DeltaWidth-1:0] delta_o,
    output logic signed [PhaseWidth-1:0] angle_o,
    output logic signed [PhaseWidth-1:0] first_angle_o
);

  localparam int unsigned NumMetrics = 2 * NumPhases;
  localparam int unsigned IndexWidth = $clog2(NumMetrics);
  localparam int unsigned LineLength = 2 * NumPhases;
  localparam int unsigned ProductLsb = 10;
  localparam int unsigned ProductWidth = 2 * MetricWidth - ProductLsb;
  localparam int unsigned RatioWidth = ProductWidth + 2;
  localparam int unsigned BiasEntries = 16;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [RatioWidth:0] ratio_t;

  // Added to 4q+2 in 1/256 sample, indexed by q/4. The parabola through a raised cosine
  // (roll-off 0.35) sampled at quarter-symbol spacing, fitted at offsets up to one sample.
  localparam logic signed [5:0] BiasTable[BiasEntries] = '{
      6'sd0,
      6'sd1,
      6'sd1,
      6'sd2,
      6'sd2,
      6'sd2,
      6'sd1,
      6'sd0,
      -6'sd1,
      -6'sd2,
      -6'sd4,
      -6'sd6,
      -6'sd9,
      -6'sd12,
      -6'sd16,
      -6'sd20
  };

  metric_t metric[NumMetrics];
  logic [MagnitudeWidth-1:0] magnitude[NumMetrics];
  logic [MagnitudeWidth-1:0] half_best_magnitude[2];
  logic [IndexWidth-1:0] half_best_index[2];
  logic select;

  // Candidate and neighbours as complex metrics
  logic [1:0] candidate_phase;
  logic candidate_half;
  logic candidate_negative;
  metric_t symbol_line[LineLength];
  metric_t half_line[LineLength];
  metric_t neighbour_m[3];
  metric_t neighbour_q[3];
  product_t product_m[3];
  product_t product_y[3];
  metric_t centre_m;
  metric_t centre_y;
  metric_t first_y;
  metric_t first_centre_m;
  metric_t first_centre_y;
  metric_t [FirstHistory-1:0] first_history;

  // Parabola and division
  ratio_t difference;
  ratio_t curvature;
  logic refine;
  logic [RatioWidth-1:0] numerator;
  logic [RatioWidth-1:0] denominator;
  logic ratio_negative;
  logic divide_start;
  logic divide_done;
  logic [QuotientWidth-1:0] quotient;

  always_comb begin
    for (int phase = 0; phase < NumPhases; phase++) begin
      metric[phase] = metric_symbol_i[phase];
      metric[NumPhases+phase] = metric_half_i[phase];
    end
    for (int index = 0; index < NumMetrics; index++) begin
      magnitude[index] = metric[index][MetricWidth-1] ? MagnitudeWidth'(-metric[index]) :
          MagnitudeWidth'(metric[index]);
    end
  end

  // Largest magnitude over two cycles, lower index first on ties
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      select <= 1'b0;
    end else begin
      select <= metrics_valid_i;
    end
  end

  for (genvar group = 0; group < 2; group++) begin : g_group
    logic [MagnitudeWidth-1:0] pair_magnitude[2];
    logic [IndexWidth-1:0] pair_index[2];

    always_comb begin
      for (int pair = 0; pair < 2; pair++) begin
        int low;
        low = 4 * group + 2 * pair;
        if (magnitude[low+1] > magnitude[low]) begin
          pair_magnitude[pair] = magnitude[low+1];
          pair_index[pair] = IndexWidth'(low + 1);
        end else begin
          pair_magnitude[pair] = magnitude[low];
          pair_index[pair] = IndexWidth'(low);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (metrics_valid_i) begin
        if (pair_magnitude[1] > pair_magnitude[0]) begin
          half_best_magnitude[group] <= pair_magnitude[1];
          half_best_index[group] <= pair_index[1];
        end else begin
          half_best_magnitude[group] <= pair_magnitude[0];
          half_best_index[group] <= pair_index[0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (metrics_valid_i) begin
      first_history <= first_history_i;
    end
  end

  // The candidate's first-half quadrature metric is known now except for a symbol-alignment
  // candidate at phase 2 or 3, whose one comes with the confirming visit
  always_ff @(posedge clk_i) begin
    if (select) begin
      logic [IndexWidth-1:0] index;
      logic [1:0] phase;
      index = (half_best_magnitude[1] > half_best_magnitude[0]) ? half_best_index[1] :
          half_best_index[0];
      phase = index[1:0];
      best_magnitude_o <= magnitude[index];
      best_phase_o <= phase;
      best_half_o <= index[2];
      best_negative_o <= metric[index][MetricWidth-1];
      best_first_m_o <= index[2] ? first_half_i[phase] : first_symbol_i[phase];
      if (index[2]) begin
        best_first_y_o <= phase[1] ? first_symbol_i[phase-2'd2] : first_history[phase[0]];
      end else begin
        best_first_y_o <= phase[1] ? '0 : first_half_i[phase+2'd2];
      end
    end
  end

  // The previous candidate stands in the early segment from the visit's first cycle to the
  // products at t = 7, so a copy taken a cycle later is exact, and the operand select no longer
  // runs from the segment register into the multipliers' first stage.
  always_ff @(posedge clk_i) begin
    candidate_phase <= peak_phase_i;
    candidate_half <= peak_half_i;
    candidate_negative <= peak_negative_i;
  end

  // Metrics by sample offset from the previous visit's tau - 7 (symbol alignment) and tau - 5
  // (half-symbol alignment). The quadrature metric of a symbol-alignment phase is the
  // half-symbol metric two samples later, and that of a half-symbol phase is the negated
  // symbol metric two samples earlier. The products take the quadrature metrics unnegated,
  // because the sign cancels in them and the negation would sit in front of the multiplier.
  always_comb begin
    int base;
    for (int offset = 0; offset < SymbolHistory; offset++) begin
      symbol_line[offset] = symbol_history_i[offset];
    end
    symbol_line[SymbolHistory] = metric_symbol_i[0];
    for (int offset = 0; offset < HalfHistory; offset++) begin
      half_line[offset] = half_history_i[offset];
    end
    for (int offset = HalfHistory; offset < LineLength; offset++) begin
      half_line[offset] = metric_half_i[offset-HalfHistory];
    end
    base = candidate_half ? int'(candidate_phase) : int'(candidate_phase) + 2;
    for (int neighbour = 0; neighbour < 3; neighbour++) begin
      if (candidate_half) begin
        neighbour_m[neighbour] = half_line[base+neighbour];
        neighbour_q[neighbour] = symbol_line[base+neighbour];
      end else begin
        neighbour_m[neighbour] = symbol_line[base+neighbour];
        neighbour_q[neighbour] = half_line[base+neighbour];
      end
    end
  end

  // Products against the candidate. The sign of the peak cancels in each of them.
  for (genvar neighbour = 0; neighbour < 3; neighbour++) begin : g_product
    sw_multiplier #(
        .AWidth     (MetricWidth),
        .BWidth     (MetricWidth),
        .ResultLsb  (ProductLsb),
        .ResultWidth(ProductWidth)
    ) u_in_phase (
        .clk_i    (clk_i),
        .a_i      (neighbour_m[neighbour]),
        .b_i      (neighbour_m[1]),
        .product_o(product_m[neighbour])
    );

    sw_multiplier #(
        .AWidth     (MetricWidth),
        .BWidth     (MetricWidth),
        .ResultLsb  (ProductLsb),
        .ResultWidth(ProductWidth)
    ) u_quadrature (
        .clk_i    (clk_i),
        .a_i      (neighbour_q[neighbour]),
        .b_i      (neighbour_q[1]),
        .product_o(product_y[neighbour])
    );
  end

  // Oriented candidate for the angle
  assign centre_m = candidate_negative ? -neighbour_m[1] : neighbour_m[1];
  assign centre_y = (candidate_negative ^ candidate_half) ? -neighbour_q[1] : neighbour_q[1];

  sw_uw_angle #(
      .AngleWidth(PhaseWidth)
  ) u_angle (
      .clk_i  (clk_i),
      .load_i (metrics_valid_i),
      .x_i    (centre_m),
      .y_i    (centre_y),
      .angle_o(angle_o)
  );

  // Same for the first half of the UW
  assign first_y = (!candidate_half && candidate_phase[1]) ? first_half_i[candidate_phase-2'd2] :
      first_y_i;
  assign first_centre_m = candidate_negative ? -first_m_i : first_m_i;
  assign first_centre_y = (candidate_negative ^ candidate_half) ? -first_y : first_y;

  sw_uw_angle #(
      .AngleWidth(PhaseWidth)
  ) u_first_angle (
      .clk_i  (clk_i),
      .load_i (metrics_valid_i),
      .x_i    (first_centre_m),
      .y_i    (first_centre_y),
      .angle_o(first_angle_o)
  );

  // Confirm the previous candidate, and sum the products into the parabola's two terms
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      confirm_o <= 1'b0;
      refine <= 1'b0;
    end else begin
      refine <= 1'b0;
      if (decide_i) begin
        logic confirm;
        confirm = (peak_magnitude_i >= threshold_i) && (peak_magnitude_i > best_magnitude_o);
        confirm_o <= confirm;
        refine <= confirm;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide_i) begin
      difference <= ratio_t'(product_m[2]) + ratio_t'(product_y[2]) - ratio_t'(product_m[0]) -
          ratio_t'(product_y[0]);
      curvature <= ((ratio_t'(product_m[1]) + ratio_t'(product_y[1])) <<< 1) -
          ratio_t'(product_m[0]) - ratio_t'(product_y[0]) - ratio_t'(product_m[2]) -
          ratio_t'(product_y[2]);
    end
  end

  // The ratio |d| = |difference| / 2 curvature is limited to just under one sample, because
  // a residual angle near 45 degrees can put the candidate a phase away from the peak
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      divide_start <= 1'b0;
    end else begin
      divide_start <= refine;
    end
  end

  always_ff @(posedge clk_i) begin
    if (refine) begin
      ratio_t twice;
      ratio_t absolute;
      twice = curvature <<< 1;
      absolute = difference[RatioWidth] ? -difference : difference;
      ratio_negative <= difference[RatioWidth];
      if (curvature <= 0) begin
        numerator   <= '0;
        denominator <= RatioWidth'(1);
      end else if (absolute >= twice) begin
        numerator   <= RatioWidth'(twice - 1'b1);
        denominator <= RatioWidth'(twice);
      end else begin
        numerator   <= RatioWidth'(absolute);
        denominator <= RatioWidth'(twice);
      end
    end
  end

  // The divider takes seven cycles, so it is always idle when the next visit decides
  /* verilator lint_off PINCONNECTEMPTY */
  sw_divider #(
      .Width        (RatioWidth),
      .QuotientWidth(QuotientWidth)
  ) u_divider (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (divide_start),
      .numerator_i  (numerator),
      .denominator_i(denominator),
      .busy_o       (),
      .done_o       (divide_done),
      .quotient_o   (quotient)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Fine offset (S+ - S-) / 2(2 S0 - S- - S+) in 1/256 sample with the bias taken out
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      delta_o <= '0;
    end else if (divide_done) begin
      logic signed [DeltaWidth-1:0] offset;
      offset = (DeltaWidth'(quotient) <<< 2) + DeltaWidth'(2) +
          DeltaWidth'(BiasTable[quotient[QuotientWidth-1-:4]]);
      delta_o <= ratio_negative ? -offset : offset;
    end
  end

endmodule
