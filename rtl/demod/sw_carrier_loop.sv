// Decision-directed OQPSK Costas loop with a proportional-integral filter in power-of-two
// gears. The error is sign(I) Q at tau minus sign(Q) I at tau + T/2, normalized by the
// amplitude estimate. On the preamble the known symbols replace the decisions, and the first
// symbol only turns the NCO to the quadrant of the preamble point. The loop holds from the
// freeze point until frame sync finds the UW.

module sw_carrier_loop
  import sw_pkg::*;
  import sw_demod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    sw_demod_measure_if.sink measure,

    input  logic        [        NcoWidth-1:0] phase_tau_i,
    input  logic signed [       FreqWidth-1:0] freq_i,
    input  logic        [      LevelWidth-1:0] amplitude_i,
    input  logic        [SymbolCountWidth-1:0] symbol_count_i,
    input  logic        [MomentCountWidth-1:0] track_count_i,
    input  logic        [FreezeCountWidth-1:0] since_detect_i,
    input  logic                               uw_found_i,
    output logic        [        NcoWidth-1:0] phase_o,
    output logic signed [       FreqWidth-1:0] freq_o
);

  localparam int unsigned ShiftedWidth = ErrorWidth + 16;
  localparam int signed NormMax = 2 ** (NormErrorWidth - 1) - 1;
  localparam logic signed [FreqWidth-1:0] FreqMax = {1'b0, {(FreqWidth - 1) {1'b1}}};

  typedef enum logic [2:0] {
    GearInit,
    GearPhase,
    GearPull,
    GearSettle,
    GearHold,
    GearEntry,
    GearTrack
  } gear_e;

  logic [1:0] valid;
  gear_e gear[2];
  logic signed [ErrorWidth-1:0] error;
  logic [5:0] level_msb;
  logic [1:0] quadrant[2];
  logic signed [NormErrorWidth-1:0] norm_error;

  // Loop gear from the symbol's place in the burst
  function automatic gear_e select_gear();
    if (uw_found_i) begin
      return (track_count_i < MomentCountWidth'(TrackGearSymbols)) ? GearEntry : GearTrack;
    end else if (since_detect_i >= FreezeCountWidth'(FreezeSamples)) begin
      return GearHold;
    end else if (symbol_count_i == '0) begin
      return GearInit;
    end else if (symbol_count_i < SymbolCountWidth'(PhaseGearSymbols)) begin
      return GearPhase;
    end else if (symbol_count_i < SymbolCountWidth'(PullGearSymbols)) begin
      return GearPull;
    end
    return GearSettle;
  endfunction

  // Phase error
  always_ff @(posedge clk_i) begin
    cplx_t tau;
    cplx_t half;
    tau  = measure.interp[1];
    half = measure.interp[3];
    if (measure.valid) begin
      gear[0] <= select_gear();
      if (uw_found_i) begin
        error <= (tau.i[InterpWidth-1] ? -ErrorWidth'(tau.q) : ErrorWidth'(tau.q)) -
            (half.q[InterpWidth-1] ? -ErrorWidth'(half.i) : ErrorWidth'(half.i));
      end else begin
        error <= ErrorWidth'(tau.q) - ErrorWidth'(half.i);
      end
      quadrant[0] <= {tau.q[InterpWidth-1], tau.i[InterpWidth-1] ^ tau.q[InterpWidth-1]};
      level_msb   <= leading_one(48'(amplitude_i));
    end
  end

  // Normalize to the amplitude, which is 2A with four fraction bits
  always_ff @(posedge clk_i) begin
    logic signed [ShiftedWidth-1:0] shifted;
    shifted = (ShiftedWidth'(error) <<< 16) >>> level_msb;
    if (shifted > ShiftedWidth'(NormMax)) begin
      norm_error <= NormErrorWidth'(NormMax);
    end else if (shifted < -ShiftedWidth'(NormMax)) begin
      norm_error <= -NormErrorWidth'(NormMax);
    end else begin
      norm_error <= NormErrorWidth'(shifted);
    end
    gear[1] <= gear[0];
    quadrant[1] <= quadrant[0];
  end

  // Gain by shift, left for a positive amount
  function automatic logic signed [NcoWidth-1:0] gain(input logic signed [NormErrorWidth-1:0] value,
                                                      input int amount);
    if (amount >= 0) begin
      return NcoWidth'(value) <<< amount;
    end
    return NcoWidth'(value) >>> (-amount);
  endfunction

  function automatic logic signed [FreqWidth-1:0] add_saturate(
      input logic signed [FreqWidth-1:0] value, input logic signed [FreqWidth-1:0] step);
    logic signed [FreqWidth:0] sum;
    sum = (FreqWidth + 1)'(value) + (FreqWidth + 1)'(step);
    if (sum > (FreqWidth + 1)'(FreqMax)) begin
      return FreqMax;
    end else if (sum < -(FreqWidth + 1)'(FreqMax)) begin
      return -FreqMax;
    end
    return FreqWidth'(sum);
  endfunction

  // Filter and NCO update
  always_ff @(posedge clk_i) begin
    if (valid[1]) begin
      unique case (gear[1])
        GearInit: begin
          phase_o <= phase_tau_i + {quadrant[1], (NcoWidth - 2)'(0)};
          freq_o  <= freq_i;
        end
        GearPhase: begin
          phase_o <= phase_tau_i + gain(norm_error, PhaseGearKp);
          freq_o  <= freq_i;
        end
        GearPull: begin
          phase_o <= phase_tau_i + gain(norm_error, PullGearKp);
          freq_o  <= add_saturate(freq_i, gain(norm_error, PullGearKi));
        end
        GearSettle: begin
          phase_o <= phase_tau_i + gain(norm_error, SettleGearKp);
          freq_o  <= add_saturate(freq_i, gain(norm_error, SettleGearKi));
        end
        GearEntry: begin
          phase_o <= phase_tau_i + gain(norm_error, EntryGearKp);
          freq_o  <= add_saturate(freq_i, gain(norm_error, EntryGearKi));
        end
        GearTrack: begin
          phase_o <= phase_tau_i + gain(norm_error, TrackGearKp);
          freq_o  <= add_saturate(freq_i, gain(norm_error, TrackGearKi));
        end
        default: begin
          phase_o <= phase_tau_i;
          freq_o  <= freq_i;
        end
      endcase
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
