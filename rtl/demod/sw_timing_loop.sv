// Early-late gate timing loop on the staggered rails. The I rail compares the interpolants a
// quarter symbol either side of tau, the Q rail those either side of tau + T/2, each signed by
// its own decision. The proportional-integral output moves the next tau, which gives the
// cursor advance and the new mu. Until frame sync finds the UW the loop holds at 4 samples
// per symbol, because the preamble carries no timing information. After it the loop also holds
// while the lock detector's decision activity is below its gate, and tau then moves at the held
// integrator alone.

module sw_timing_loop
  import sw_pkg::*;
  import sw_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    sw_demod_measure_if.sink measure,

    input  logic        [              MuWidth-1:0] mu_i,
    input  logic signed [TimingIntegratorWidth-1:0] integrator_i,
    input  logic        [           LevelWidth-1:0] amplitude_i,
    input  logic                                    uw_found_i,
    input  logic                                    uw_seen_i,
    input  logic        [    LockActivityWidth-1:0] activity_i,
    output logic        [              MuWidth-1:0] mu_o,
    output logic signed [TimingIntegratorWidth-1:0] integrator_o,
    output logic        [            StepWidth-1:0] advance_o
);

  localparam int unsigned ShiftedWidth = ErrorWidth + 16;
  localparam int signed NormMax = 2 ** (NormErrorWidth - 1) - 1;
  localparam int unsigned ControlWidth = TimingIntegratorWidth + 2;
  localparam int unsigned ControlShift = TimingIntegratorWidth - MuWidth;
  // At most half a sample of correction per symbol, in 2^-16 samples
  localparam int signed StepMax = 2 ** (MuWidth - 1);
  localparam int unsigned PositionWidth = MuWidth + StepWidth;
  localparam int unsigned IntegratorSumWidth = TimingIntegratorWidth + 1;
  localparam int signed IntegratorMax = 2 ** (TimingIntegratorWidth - 1) - 1;
  localparam int signed IntegratorMin = -(2 ** (TimingIntegratorWidth - 1));
  localparam int unsigned IntegralShift = -TimingKi;
  // Half an LSB of the step, carried in the proportional term
  localparam int signed StepHalf = 2 ** (ControlShift - 1);

  logic [3:0] valid;
  logic [2:0] tracking;
  logic signed [ErrorWidth-1:0] error;
  logic [5:0] level_msb;
  logic active;
  logic signed [NormErrorWidth-1:0] norm_error;
  logic signed [ControlWidth-1:0] proportional;
  logic integral_round;
  logic signed [MuWidth+1:0] correction;

  // Early-late error
  always_ff @(posedge clk_i) begin
    logic signed [ErrorWidth-1:0] rail_i;
    logic signed [ErrorWidth-1:0] rail_q;
    if (measure.valid) begin
      rail_i = ErrorWidth'(measure.interp[2].i) - ErrorWidth'(measure.interp[0].i);
      rail_q = ErrorWidth'(measure.interp[4].q) - ErrorWidth'(measure.interp[2].q);
      error <= (measure.interp[1].i[InterpWidth-1] ? -rail_i : rail_i) +
          (measure.interp[3].q[InterpWidth-1] ? -rail_q : rail_q);
      level_msb <= leading_one(48'(amplitude_i));
      // A constant carrier gives the detector nothing but noise, so we take the lock surplus
      // gate of the same symbol, which reads the activity before it
      active <= !uw_seen_i || (activity_i >= LockActivityWidth'(LockActivityGate));
    end
  end

  // Normalize to the amplitude. Both shifts of the loop filter round to nearest, because a
  // truncating shift drifts by half an LSB every symbol, and on a constant carrier, where the
  // detector sees only noise, nothing pulls that back. The integral shift rounds ties away from
  // zero, since the normalized error often has zero low bits.
  always_ff @(posedge clk_i) begin
    logic signed [  ShiftedWidth-1:0] shifted;
    logic signed [NormErrorWidth-1:0] limited;
    shifted = (ShiftedWidth'(error) <<< 16) >>> level_msb;
    if (shifted > ShiftedWidth'(NormMax)) begin
      limited = NormErrorWidth'(NormMax);
    end else if (shifted < -ShiftedWidth'(NormMax)) begin
      limited = -NormErrorWidth'(NormMax);
    end else begin
      limited = NormErrorWidth'(shifted);
    end
    norm_error <= limited;
    integral_round <= limited[IntegralShift-1] &&
        (!limited[NormErrorWidth-1] || (limited[IntegralShift-2:0] != '0));
  end

  // Loop filter, both paths in 2^-24 samples per symbol. The integrator saturates at half a
  // sample per symbol, because a wrap would swing tau from one extreme of the step to the other.
  always_ff @(posedge clk_i) begin
    logic signed [IntegratorSumWidth-1:0] sum;
    if (valid[1]) begin
      if (tracking[1] && active) begin
        sum = IntegratorSumWidth'(integrator_i) + (IntegratorSumWidth'(norm_error) >>> IntegralShift) +
            IntegratorSumWidth'($signed({1'b0, integral_round}));
        if (sum > IntegratorSumWidth'(IntegratorMax)) begin
          integrator_o <= TimingIntegratorWidth'(IntegratorMax);
        end else if (sum < IntegratorSumWidth'(IntegratorMin)) begin
          integrator_o <= TimingIntegratorWidth'(IntegratorMin);
        end else begin
          integrator_o <= TimingIntegratorWidth'(sum);
        end
        proportional <= (ControlWidth'(norm_error) <<< TimingKp) + ControlWidth'(StepHalf);
      end else begin
        integrator_o <= integrator_i;
        proportional <= ControlWidth'(StepHalf);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    logic signed [ControlWidth-1:0] control;
    logic signed [ControlWidth-1:0] step;
    if (valid[2]) begin
      control = proportional + ControlWidth'(integrator_o);
      step = control >>> ControlShift;
      if (!tracking[2]) begin
        correction <= '0;
      end else if (step > ControlWidth'(StepMax)) begin
        correction <= (MuWidth + 2)'(StepMax);
      end else if (step < -ControlWidth'(StepMax)) begin
        correction <= -(MuWidth + 2)'(StepMax);
      end else begin
        correction <= (MuWidth + 2)'(step);
      end
    end
  end

  // Next tau from this one plus a symbol plus the correction
  always_ff @(posedge clk_i) begin
    logic [PositionWidth-1:0] position;
    if (valid[3]) begin
      position = {StepWidth'(SamplesPerSymbol), mu_i} + PositionWidth'(correction);
      advance_o <= position[MuWidth+:StepWidth];
      mu_o <= position[MuWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid <= '0;
      tracking <= '0;
    end else begin
      valid <= {valid[2:0], measure.valid};
      tracking <= {tracking[1:0], uw_found_i};
    end
  end

endmodule
