// One preamble reference's update from the angle of a search record

module sw_uw_reference_update
  import sw_demod_pkg::PhaseWidth;
  import sw_fsync_pkg::*;
#(
    parameter bit WideFirst = 1'b1,
    parameter int unsigned TakeScore = ReferenceTakeScore
) (
    input logic clk_i,

    // Angle at t = 13, shared fields from t = 14
    input  logic                               measure_i,
    input  logic       [       PhaseWidth-1:0] angle_i,
    input  reference_t                         reference_i,
    input  logic                               update_i,
    input  logic                               write_i,
    input  logic       [       PhaseWidth-1:0] measured_i,
    input  logic       [       PhaseWidth-1:0] step_i,
    input  logic                               first_i,
    input  logic                               restart_allowed_i,
    input  logic       [ReferenceAgeShift-1:0] age_phase_i,
    input  logic                               seeded_i,
    input  logic       [   ReferenceWidth-1:0] seed_phase_i,
    output reference_t                         reference_o
);

  localparam int unsigned ReferenceLsb = PhaseWidth - ReferenceWidth;
  localparam logic [ReferenceScoreWidth-1:0] ScoreMax = '1;
  localparam logic [ReferenceCountWidth-1:0] CountMax = '1;

  logic [PhaseWidth-1:0] difference;
  reference_t held;
  logic near;
  logic [PhaseWidth-1:0] pulled;
  logic [PhaseWidth-1:0] step_taken;
  logic [ReferenceCountWidth-1:0] updated_count;
  logic [ReferenceScoreWidth-1:0] updated_score;
  logic updated_closed;

  always_ff @(posedge clk_i) begin
    if (measure_i) begin
      difference <= angle_i - {reference_i.phase, ReferenceLsb'(0)};
      held <= reference_i;
    end
  end

  // Within 45 degrees when the top three bits of the difference agree, within 90 when the top two
  // do. With WideFirst a reference that holds only symbol 0 takes the wider gate, because a noisy
  // symbol 0 would otherwise leave the preamble symbols after it outside.
  always_comb begin
    if (WideFirst && held.count == '0) begin
      near = (difference[PhaseWidth-1-:2] == 2'b00) || (difference[PhaseWidth-1-:2] == 2'b11);
    end else begin
      near = (difference[PhaseWidth-1-:3] == 3'b000) || (difference[PhaseWidth-1-:3] == 3'b111);
    end
  end

  // Symbol 0 sets the reference. Later near symbols pull it while the score is at most TakeScore,
  // and the score runs once a second symbol has been taken. A closed reference ages instead.
  // From symbol 16 a reference that still holds only the symbol that set it is set again by a
  // symbol that is not near, because a noisy symbol 0 would otherwise shut out the preamble.
  always_ff @(posedge clk_i) begin
    logic restart;
    logic accepted;
    logic [ReferenceCountWidth-1:0] count;
    logic [1:0] shift;
    if (update_i) begin
      restart = first_i || (restart_allowed_i && !near && !held.closed && held.count == '0);
      accepted = near && !first_i && !held.closed && (held.score <= ReferenceScoreWidth'(TakeScore));
      count = (accepted && held.count != CountMax) ? held.count + 1'b1 : held.count;
      shift = (count == CountMax) ? 2'd3 : (count >= 3'd3) ? 2'd2 : (count >= 3'd1) ? 2'd1 : 2'd0;

      updated_count <= restart ? '0 : count;
      updated_closed <= !restart &&
          (held.closed || held.score >= ReferenceScoreWidth'(ReferenceCloseScore));
      if (restart) begin
        pulled <= measured_i;
        updated_score <= '0;
      end else begin
        pulled <= {held.phase, ReferenceLsb'(0)} + (accepted ? PhaseWidth'($signed(
            difference
        ) >>> shift) : '0);
        if (held.closed) begin
          updated_score <= (age_phase_i == '0 && held.score != ScoreMax) ?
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
      step_taken <= held.closed ? PhaseWidth'($signed(step_i) >>> 1) : step_i;
    end
  end

  // Loop step off, then rounded to the stored width. A seeded symbol opens the reference again
  // at the seed's preamble point with full weight, in place of its own update.
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      if (seeded_i) begin
        reference_o.phase  <= seed_phase_i;
        reference_o.count  <= CountMax;
        reference_o.score  <= '0;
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

endmodule
