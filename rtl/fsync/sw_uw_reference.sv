// Preamble carrier phase against the NCO, kept beside the carrier loop while the UW is searched,
// and the UW rotation reported against it. Every search record measures the angle of its point a
// sample before tau, pulls the reference towards it when it lies near and takes the loop's own step
// off, so the first UW chips that turn the NCO leave the reference where the preamble put it. A
// narrow reference beside it serves a UW found at the first candidate. The preamble estimate's load
// and every clean follow block of the carrier loop open the main one again at the NCO's preamble
// point. At confirmation the rotation is the UW's angle against the reference, walked back from the
// middle of the UW to its start.

module sw_uw_reference
  import sw_demod_pkg::InterpWidth, sw_demod_pkg::NcoWidth, sw_demod_pkg::PhaseWidth;
  import sw_demod_pkg::cplx_t;
  import sw_fsync_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Record with symbol.valid, the context at t = 13 and 14, the next state from t = 16
    input  logic                           start_i,
    input  cplx_t                          point_i,
    input  logic            [NcoWidth-1:0] derotation_i,
    input  logic            [NcoWidth-1:0] nco_i,
    input  logic                           hold_i,
    input  logic                           measure_i,
    input  logic            [        15:0] symbol_count_i,
    input  reference_seed_t                seed_i,
    input  reference_t                     reference_i,
    output reference_t                     reference_o,
    input  reference_t                     narrow_i,
    output reference_t                     narrow_o,

    // Confirmation at t = 19 and 20, rotation from t = 22
    input  logic                         anchor_i,
    input  logic                         report_i,
    input  logic        [           1:0] rotation_i,
    input  logic signed [PhaseWidth-1:0] angle_i,
    input  logic signed [PhaseWidth-1:0] first_angle_i,
    input  logic        [ReferenceWidth-1:0] confirm_phase_i,
    input  logic                             confirm_closed_i,
    input  logic        [ReferenceScoreWidth-1:0] confirm_age_i,
    output logic        [           1:0] rotation_o
);

  localparam int unsigned PointWidth = InterpWidth + 2;
  localparam int unsigned AngleLatency = AngleIterations + 1;
  localparam int unsigned ReferenceLsb = PhaseWidth - ReferenceWidth;
  localparam logic [PhaseWidth-1:0] HalfCycle = PhaseWidth'(1) << (PhaseWidth - 1);
  localparam logic [PhaseWidth-1:0] EighthCycle = PhaseWidth'(1) << (PhaseWidth - 3);
  localparam logic [ReferenceWidth-1:0] SeedOffset = ReferenceWidth'(1) << (ReferenceWidth - 3);

  logic signed [PointWidth-1:0] point_x;
  logic signed [PointWidth-1:0] point_y;
  logic signed [PointWidth-1:0] folded_x;
  logic signed [PointWidth-1:0] folded_y;
  logic fold;
  logic load;
  logic [AngleLatency-1:0] fold_delay;
  logic signed [PhaseWidth-1:0] point_angle;

  logic [NcoWidth-1:0] step_start;
  logic [PhaseWidth-1:0] step_held;
  logic [PhaseWidth-1:0] angle;
  logic [PhaseWidth-1:0] measured;
  logic [PhaseWidth-1:0] step_rounded;
  logic first;
  logic restart_allowed;
  logic [1:0] step_valid;
  logic seeded;
  logic [ReferenceWidth-1:0] seed_phase;

  logic [PhaseWidth-1:0] rotation_anchor;
  logic [PhaseWidth-1:0] rotation_base;
  logic signed [PhaseWidth-1:0] half_walk;
  logic use_reference;
  logic report_step;

  // Point turned by -45 degrees onto the preamble point, and by half a cycle more when it lies
  // in the left half plane, which only symbol 0 does before the quadrant turn
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      point_x <= PointWidth'(point_i.i) + PointWidth'(point_i.q);
      point_y <= PointWidth'(point_i.q) - PointWidth'(point_i.i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load <= 1'b0;
    end else begin
      load <= start_i;
    end
  end

  assign fold = point_x < 0;
  assign folded_x = fold ? -point_x : point_x;
  assign folded_y = fold ? -point_y : point_y;

  sw_uw_angle #(
      .AngleWidth(PhaseWidth),
      .InputWidth(PointWidth)
  ) u_point_angle (
      .clk_i  (clk_i),
      .load_i (load),
      .x_i    (folded_x),
      .y_i    (folded_y),
      .angle_o(point_angle)
  );

  always_ff @(posedge clk_i) begin
    fold_delay <= {fold_delay[AngleLatency-2:0], load && fold};
  end

  // Loop step of the record, rounded to the phase, kept until the angle is in. It is the NCO
  // after the loop update minus the phase the record was derotated with.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      step_start <= nco_i - derotation_i;
    end
    if (hold_i) begin
      step_held <= step_start[NcoWidth-1-:PhaseWidth] +
          PhaseWidth'(step_start[NcoWidth-PhaseWidth-1]);
    end
  end

  // Angle and the fields both references share
  assign angle = PhaseWidth'(point_angle) + (fold_delay[AngleLatency-1] ? HalfCycle : '0);

  always_ff @(posedge clk_i) begin
    if (measure_i) begin
      measured <= angle;
      step_rounded <= step_held;
      first <= symbol_count_i == '0;
      restart_allowed <= symbol_count_i >= 16'(ReferenceRestartSymbol);
      seeded <= seed_i.valid;
      seed_phase <= seed_i.angle - SeedOffset;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_valid <= '0;
    end else begin
      step_valid <= {step_valid[0], measure_i};
    end
  end

  sw_uw_reference_update u_main (
      .clk_i            (clk_i),
      .measure_i        (measure_i),
      .angle_i          (angle),
      .reference_i      (reference_i),
      .update_i         (step_valid[0]),
      .write_i          (step_valid[1]),
      .measured_i       (measured),
      .step_i           (step_rounded),
      .first_i          (first),
      .restart_allowed_i(restart_allowed),
      .age_phase_i      (symbol_count_i[ReferenceAgeShift-1:0]),
      .seeded_i         (seeded),
      .seed_phase_i     (seed_phase),
      .reference_o      (reference_o)
  );

  // The narrow reference keeps the 45-degree gate and takes symbols only at a score of 0. It is
  // never seeded, because only a UW at the first candidate reads it.
  sw_uw_reference_update #(
      .WideFirst(1'b0),
      .TakeScore(0)
  ) u_narrow (
      .clk_i            (clk_i),
      .measure_i        (measure_i),
      .angle_i          (angle),
      .reference_i      (narrow_i),
      .update_i         (step_valid[0]),
      .write_i          (step_valid[1]),
      .measured_i       (measured),
      .step_i           (step_rounded),
      .first_i          (first),
      .restart_allowed_i(restart_allowed),
      .age_phase_i      (symbol_count_i[ReferenceAgeShift-1:0]),
      .seeded_i         (1'b0),
      .seed_phase_i     (seed_phase),
      .reference_o      (narrow_o)
  );

  // Rotation against the reference at the start of the UW. The whole UW's angle holds at its
  // middle, and the halves give the walk of 2e over the 32 symbols back to its start.
  always_ff @(posedge clk_i) begin
    if (anchor_i) begin
      rotation_anchor <= {rotation_i, (PhaseWidth - 2)'(0)} - {confirm_phase_i, ReferenceLsb'(0)} +
          EighthCycle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_i) begin
      rotation_base <= rotation_anchor + PhaseWidth'(angle_i);
      half_walk <= angle_i - first_angle_i;
      use_reference <= !confirm_closed_i ||
          confirm_age_i < ReferenceScoreWidth'(ReferenceStaleAge);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_step <= 1'b0;
    end else begin
      report_step <= report_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_step) begin
      rotation_o <= use_reference ?
          2'((rotation_base - PhaseWidth'(half_walk <<< 1)) >> (PhaseWidth - 2)) : rotation_i;
    end
  end

endmodule
