// UW peak decision. The strongest of the eight metrics of a visit becomes the channel's
// candidate, and the candidate of the previous visit is confirmed when it clears the
// threshold and the current visit is weaker. A confirmed peak is refined by a parabola over
// its phase and the two neighbouring phases, whose ratio comes from the shared sequential
// divider, and by a small table for the bias of the parabola on the raised-cosine peak.

module sw_uw_peak
  import sw_pkg::*;
  import sw_fsync_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Metrics of this visit at t = 7, the previous visit's phase 3 metrics at t = 8
    input logic                          metrics_valid_i,
    input logic signed [MetricWidth-1:0] metric_symbol_i[NumPhases],
    input logic signed [MetricWidth-1:0] metric_half_i  [NumPhases],
    input logic signed [MetricWidth-1:0] edge_symbol_i,
    input logic signed [MetricWidth-1:0] edge_half_i,

    // Previous candidate, at t = 9
    input logic                             decide_i,
    input logic        [MagnitudeWidth-1:0] threshold_i,
    input logic        [MagnitudeWidth-1:0] peak_magnitude_i,
    input logic        [               1:0] peak_phase_i,
    input logic                             peak_half_i,
    input logic                             peak_negative_i,
    input logic signed [   MetricWidth-1:0] peak_lower_i,
    input logic signed [   MetricWidth-1:0] peak_upper_i,

    // This visit as the next candidate, from t = 9
    output logic        [MagnitudeWidth-1:0] best_magnitude_o,
    output logic        [               1:0] best_phase_o,
    output logic                             best_half_o,
    output logic                             best_negative_o,
    output logic signed [   MetricWidth-1:0] best_lower_o,
    output logic signed [   MetricWidth-1:0] best_upper_o,

    // Confirmation from t = 10, fine offset in 1/256 sample from t = 18
    output logic                         confirm_o,
    output logic signed [DeltaWidth-1:0] delta_o
);

  localparam int unsigned NumMetrics = 2 * NumPhases;
  localparam int unsigned IndexWidth = $clog2(NumMetrics);
  localparam int unsigned RatioWidth = MetricWidth + 1;
  localparam int unsigned BiasEntries = 16;

  typedef logic signed [MetricWidth-1:0] metric_t;

  // Added to 2q+1, indexed by q/4, from the parabola through a raised cosine (roll-off 0.35)
  // sampled at quarter-symbol spacing.
  localparam logic [1:0] BiasTable[BiasEntries] = '{
      2'd0,
      2'd0,
      2'd1,
      2'd1,
      2'd1,
      2'd1,
      2'd2,
      2'd2,
      2'd2,
      2'd2,
      2'd2,
      2'd2,
      2'd1,
      2'd1,
      2'd1,
      2'd0
  };

  metric_t metric[NumMetrics];
  logic [MagnitudeWidth-1:0] magnitude[NumMetrics];
  logic [MagnitudeWidth-1:0] half_best_magnitude[2];
  logic [IndexWidth-1:0] half_best_index[2];
  logic select;

  logic [RatioWidth-1:0] numerator;
  logic [RatioWidth-1:0] denominator;
  logic ratio_negative;
  logic divide_start;
  logic divide_done;
  logic [QuotientWidth-1:0] quotient;

  function automatic metric_t oriented(input metric_t value, input logic negative);
    return negative ? -value : value;
  endfunction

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
    if (select) begin
      logic [IndexWidth-1:0] index;
      logic [1:0] phase;
      logic half;
      logic negative;
      metric_t lower;
      metric_t upper;
      index = (half_best_magnitude[1] > half_best_magnitude[0]) ? half_best_index[1] :
          half_best_index[0];
      phase = index[1:0];
      half = index[2];
      negative = metric[index][MetricWidth-1];
      if (phase == '0) begin
        lower = half ? edge_half_i : edge_symbol_i;
      end else begin
        lower = metric[{half, phase-1'b1}];
      end
      upper = (phase == 2'd3) ? '0 : metric[{half, phase+1'b1}];
      best_magnitude_o <= magnitude[index];
      best_phase_o <= phase;
      best_half_o <= half;
      best_negative_o <= negative;
      best_lower_o <= oriented(lower, negative);
      best_upper_o <= oriented(upper, negative);
    end
  end

  // Confirm the previous candidate. Its upper neighbour may be phase 0 of this visit.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      confirm_o <= 1'b0;
      divide_start <= 1'b0;
    end else begin
      divide_start <= 1'b0;
      if (decide_i) begin
        metric_t upper;
        logic signed [RatioWidth:0] difference;
        logic signed [RatioWidth:0] curvature;
        logic confirm;
        upper = peak_upper_i;
        if (peak_phase_i == 2'd3) begin
          upper = oriented(peak_half_i ? metric_half_i[0] : metric_symbol_i[0], peak_negative_i);
        end
        difference = (RatioWidth + 1)'(upper) - (RatioWidth + 1)'(peak_lower_i);
        curvature = ($signed((RatioWidth + 1)'(peak_magnitude_i)) <<< 1) -
            (RatioWidth + 1)'(peak_lower_i) - (RatioWidth + 1)'(upper);
        confirm = (peak_magnitude_i >= threshold_i) && (peak_magnitude_i > best_magnitude_o);
        confirm_o <= confirm;
        ratio_negative <= difference[RatioWidth];
        if (curvature > 0) begin
          numerator   <= RatioWidth'(difference[RatioWidth] ? -difference : difference);
          denominator <= RatioWidth'(curvature);
        end else begin
          numerator   <= '0;
          denominator <= RatioWidth'(1);
        end
        divide_start <= confirm;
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

  // Fine offset (m+ - m-) / 2(2m0 - m- - m+) with the bias taken out
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      delta_o <= '0;
    end else if (divide_done) begin
      logic [DeltaWidth-1:0] offset;
      offset = (DeltaWidth'(quotient) << 1) + 1'b1 +
          DeltaWidth'(BiasTable[quotient[QuotientWidth-1-:4]]);
      delta_o <= ratio_negative ? -$signed(offset) : $signed(offset);
    end
  end

endmodule
