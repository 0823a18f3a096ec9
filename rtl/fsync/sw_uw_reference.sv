// Preamble carrier phase against the NCO, kept beside the carrier loop while the UW is searched,
// and the UW rotation reported against it. Every search record measures the angle of its point a
// sample before tau, pulls the reference towards it when it lies within 45 degrees and takes the
// loop's own step off, so the first UW chips that turn the NCO leave the reference where the
// preamble put it. The preamble estimate's load and every clean follow block of the carrier loop
// open it again at the NCO's preamble point. At confirmation the rotation is the UW's angle against
// the reference, walked back from the middle of the UW to its start.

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
  localparam logic [ReferenceScoreWidth-1:0] ScoreMax = '1;
  localparam logic [ReferenceCountWidth-1:0] CountMax = '1;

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
  logic [PhaseWidth-1:0] measured;
  logic [PhaseWidth-1:0] difference;
  logic [PhaseWidth-1:0] step_rounded;
  logic [PhaseWidth-1:0] step_taken;
  logic first;
  logic restart_allowed;
  logic near;
  reference_t held;
  logic [1:0] step_valid;
  logic [PhaseWidth-1:0] pulled;
  logic [ReferenceCountWidth-1:0] updated_count;
  logic [ReferenceScoreWidth-1:0] updated_score;
  logic updated_closed;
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

  // Angle against the reference
  always_ff @(posedge clk_i) begin
    logic [PhaseWidth-1:0] angle;
    if (measure_i) begin
      angle = PhaseWidth'(point_angle) + (fold_delay[AngleLatency-1] ? HalfCycle : '0);
      measured <= angle;
      difference <= angle - {reference_i.phase, ReferenceLsb'(0)};
      step_rounded <= step_held;
      first <= symbol_count_i == '0;
      restart_allowed <= symbol_count_i >= 16'(ReferenceRestartSymbol);
      held <= reference_i;
      seeded <= seed_i.valid;
      seed_phase <= seed_i.angle - SeedOffset;
    end
  end

  // Symbol 0 sets the reference. Later symbols within 45 degrees pull it while the score is 0,
  // and the score runs once a second symbol has been taken. A closed reference ages instead.
  // From symbol 16 a reference that still holds only the symbol that set it is set again by a
  // symbol that is not near, because a noisy symbol 0 would otherwise shut out the preamble.
  // Within 45 degrees when the top three bits of the difference agree
  assign near = (difference[PhaseWidth-1-:3] == 3'b000) || (difference[PhaseWidth-1-:3] == 3'b111);

  always_ff @(posedge clk_i) begin
    logic restart;
    logic accepted;
    logic [ReferenceCountWidth-1:0] count;
    logic [1:0] shift;
    if (step_valid[0]) begin
      restart = first || (restart_allowed && !near && !held.closed && held.count == '0);
      accepted = near && !first && !held.closed && (held.score == '0);
      count = (accepted && held.count != CountMax) ? held.count + 1'b1 : held.count;
      shift = (count == CountMax) ? 2'd3 : (count >= 3'd3) ? 2'd2 : (count >= 3'd1) ? 2'd1 : 2'd0;

      updated_count <= restart ? '0 : count;
      updated_closed <= !restart &&
          (held.closed || held.score >= ReferenceScoreWidth'(ReferenceCloseScore));
      if (restart) begin
        pulled <= measured;
        updated_score <= '0;
      end else begin
        pulled <= {held.phase, ReferenceLsb'(0)} +
            (accepted ? PhaseWidth'($signed(difference) >>> shift) : '0);
        if (held.closed) begin
          updated_score <= (symbol_count_i[ReferenceAgeShift-1:0] == '0 && held.score != ScoreMax) ?
              held.score + 1'b1 : held.score;
        end else if (held.score >= ReferenceScoreWidth'(ReferenceCloseScore)) begin
          updated_score <= '0;
        end else if (count == '0) begin
          updated_score <= held.score;
        end else if (near) begin
          updated_score <= (held.score == '0) ? '0 : held.score - 1'b1;
        end else begin
          updated_score <= (held.score > ScoreMax - ReferenceScoreWidth'(ReferenceScoreUp)) ?
              ScoreMax : held.score + ReferenceScoreWidth'(ReferenceScoreUp);
        end
      end

      // Only half of a loop step is taken off a closed reference. Its steps fall on UW chips,
      // and the UW angle sees a step on an early chip through most of the UW but one on a late
      // chip hardly at all.
      step_taken <= held.closed ? PhaseWidth'($signed(step_rounded) >>> 1) : step_rounded;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_valid <= '0;
    end else begin
      step_valid <= {step_valid[0], measure_i};
    end
  end

  // Loop step off, then rounded to the stored width. A seeded symbol opens the reference again
  // at the seed's preamble point with full weight, in place of its own update.
  always_ff @(posedge clk_i) begin
    if (step_valid[1]) begin
      if (seeded) begin
        reference_o.phase <= seed_phase;
        reference_o.count <= CountMax;
        reference_o.score <= '0;
        reference_o.closed <= 1'b0;
      end else begin
        reference_o.phase <= ReferenceWidth'((pulled - step_taken +
                                              PhaseWidth'(2 ** (ReferenceLsb - 1))) >> ReferenceLsb);
        reference_o.count <= updated_count;
        reference_o.score <= updated_score;
        reference_o.closed <= updated_closed;
      end
    end
  end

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
