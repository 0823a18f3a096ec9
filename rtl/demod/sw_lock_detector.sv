// Lock detector for the tracked part of a burst. Two averages run from the symbol where
// frame sync reports the UW: the decision-rail level |I(tau)| + |Q(tau+T/2)| and the surplus of
// the decision rails over the cross rails at the same instants. Lock is lost when the level falls
// below 5/8 of the preamble amplitude or the surplus turns negative (the carrier no longer sits on
// the decision rails). The surplus comes only from decision transitions, so it moves only while a
// count of recent decision changes is high, and a constant stretch of payload leaves it alone.

module sw_lock_detector
  import sw_pkg::*;
  import sw_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    sw_demod_measure_if.sink measure,

    input  logic        [       LevelWidth-1:0] amplitude_i,
    input  logic        [       LevelWidth-1:0] energy_i,
    input  logic signed [  LockMetricWidth-1:0] metric_i,
    input  logic                                uw_found_i,
    input  logic                                uw_seen_i,
    input  logic                                previous_sign_i_i,
    input  logic                                previous_sign_q_i,
    input  logic        [LockActivityWidth-1:0] activity_i,
    output logic        [       LevelWidth-1:0] energy_o,
    output logic signed [  LockMetricWidth-1:0] metric_o,
    output logic        [LockActivityWidth-1:0] activity_o,
    output logic                                locked_o
);

  localparam int unsigned EnergyFraction = LevelWidth - RailSumWidth;
  localparam int unsigned MetricFraction = 6;

  logic [1:0] valid;
  logic [RailSumWidth-1:0] level;
  logic signed [RailSumWidth:0] surplus;
  logic active;
  logic [1:0] changes;

  function automatic logic [InterpWidth-1:0] magnitude(input logic signed [InterpWidth-1:0] value);
    return value[InterpWidth-1] ? InterpWidth'(-value) : InterpWidth'(value);
  endfunction

  // Rail levels
  always_ff @(posedge clk_i) begin
    logic [RailSumWidth-1:0] cross_level;
    if (measure.valid) begin
      level <= RailSumWidth'(magnitude(
          measure.interp[1].i
      )) + RailSumWidth'(magnitude(
          measure.interp[3].q
      ));
      cross_level = RailSumWidth'(magnitude(measure.interp[1].q)) +
          RailSumWidth'(magnitude(measure.interp[3].i));
      // The gate looks only at earlier symbols, because this symbol's own decisions are
      // correlated with its surplus terms. The restart symbol opens it and counts no change,
      // as its previous decisions were taken before frame sync turned the NCO.
      active <= !uw_seen_i || (activity_i >= LockActivityWidth'(LockActivityGate));
      changes <= uw_seen_i ?
          2'(previous_sign_i_i != measure.interp[1].i[InterpWidth-1]) +
          2'(previous_sign_q_i != measure.interp[3].q[InterpWidth-1]) : 2'd0;
      surplus <= $signed(
          {1'b0, RailSumWidth'(magnitude(
              measure.interp[1].i
          )) + RailSumWidth'(magnitude(
              measure.interp[3].q
          ))}
      ) - $signed(
          {1'b0, cross_level}
      );
    end
  end

  // Averages, restarted at the UW with the preamble amplitude and 1/8 of it
  always_ff @(posedge clk_i) begin
    logic [LevelWidth-1:0] energy;
    logic signed [LockMetricWidth-1:0] metric;
    logic signed [LevelWidth:0] energy_step;
    logic signed [LockMetricWidth-1:0] metric_step;
    if (valid[0]) begin
      if (!uw_found_i) begin
        energy_o <= '0;
        metric_o <= '0;
      end else begin
        energy = uw_seen_i ? energy_i : amplitude_i;
        metric = uw_seen_i ? metric_i : LockMetricWidth'(amplitude_i >> 1);
        energy_step = ($signed({1'b0, level, EnergyFraction'(0)}) - $signed({1'b0, energy})) >>>
            LockEnergyShift;
        metric_step = ((LockMetricWidth'(surplus) <<< MetricFraction) - metric) >>> LockMetricShift;
        energy_o <= LevelWidth'($signed({1'b0, energy}) + energy_step);
        metric_o <= active ? metric + metric_step : metric;
      end
    end
  end

  // Decision activity, full at the UW
  always_ff @(posedge clk_i) begin
    logic [LockActivityWidth-1:0] activity;
    logic [LockActivityWidth+1:0] raised;
    if (valid[0]) begin
      activity = uw_seen_i ? activity_i : '1;
      raised = (LockActivityWidth + 2)'(activity) + (LockActivityWidth + 2)'(changes) *
          (LockActivityWidth + 2)'(LockActivityRise);
      if (raised == '0) begin
        activity_o <= '0;
      end else if (raised > (LockActivityWidth + 2)'({LockActivityWidth{1'b1}}) + 1'b1) begin
        activity_o <= '1;
      end else begin
        activity_o <= LockActivityWidth'(raised - 1'b1);
      end
    end
  end

  // Decision
  always_ff @(posedge clk_i) begin
    logic [LevelWidth-1:0] floor;
    if (valid[1]) begin
      floor = (amplitude_i >> 1) + (amplitude_i >> 3);
      locked_o <= !uw_found_i || ((energy_o >= floor) && !metric_o[LockMetricWidth-1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid <= '0;
    end else begin
      valid <= {valid[0], measure.valid};
    end
  end

endmodule
