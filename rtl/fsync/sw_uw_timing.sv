// TOA assembly and timing preset after a confirmed UW. The UW's last I-rail instant is the
// peak visit's tau plus the peak phase offset plus the fine offset, half a symbol earlier
// for a 90 or 270 degree rotation. The first header symbol is fetched at that instant plus
// one symbol. The carrier phase takes the rotation and the residual angle, and is moved by
// the same step at the loop frequency. A burst without the preamble estimate also gets the
// frequency error measured across the UW, and the phase walk it caused up to the header.

module sw_uw_timing
  import sw_pkg::*;
  import sw_demod_pkg::MuWidth, sw_demod_pkg::PhaseWidth;
  import sw_fsync_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // At t = 19, angle from t = 20
    input logic                         start_i,
    input logic signed [DeltaWidth-1:0] delta_i,
    input logic        [           1:0] phase_i,
    input logic                         half_i,
    input logic        [CountWidth-1:0] tau_sample_i,
    input logic        [  SubWidth-1:0] tau_fraction_i,
    input logic        [           2:0] fetch_offset_i,
    input logic signed [   FreqWidth:0] freq_i,
    input logic        [PhaseWidth-1:0] carrier_phase_i,
    input logic        [           1:0] rotation_i,
    input logic signed [PhaseWidth-1:0] angle_i,
    input logic signed [PhaseWidth-1:0] first_angle_i,
    input logic                         estimate_i,
    input logic signed [ FreqWidth-1:0] loop_freq_i,

    // From t = 21, toa and carrier phase from t = 22
    output logic [ StepWidth-1:0] advance_o,
    output logic [   MuWidth-1:0] mu_o,
    output logic [  ToaWidth-1:0] toa_o,
    output logic [PhaseWidth-1:0] carrier_phase_o,
    output logic signed [FreqWidth-1:0] loop_freq_o
);

  localparam int unsigned OffsetWidth = 12;
  localparam int unsigned MoveWidth = 13;
  localparam int unsigned LowWidth = 12;
  localparam int SampleFraction = 256;

  logic [1:0] step;
  logic signed [OffsetWidth-1:0] offset;
  logic signed [MoveWidth-1:0] move;
  logic [LowWidth:0] toa_low;
  logic signed [PhaseWidth-1:0] correction;
  logic [PhaseWidth-1:0] turned_phase;
  logic signed [PhaseWidth-1:0] half_walk;
  logic [PhaseWidth-1:0] phase_offset;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step <= '0;
    end else begin
      step <= {step[0], start_i};
    end
  end

  // Offset of the first header symbol from the visit's tau sample, and of the fetch from the
  // nominal next symbol, both in 1/256 sample
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      logic signed [OffsetWidth-1:0] whole;
      whole = OffsetWidth'(signed'({1'b0, phase_i}) - 3'sd2) - (half_i ? OffsetWidth'(2) : '0);
      offset <= (whole <<< SubWidth) + OffsetWidth'(tau_fraction_i) + OffsetWidth'(delta_i);
      move <= (MoveWidth'(whole) <<< SubWidth) + MoveWidth'(delta_i) -
          MoveWidth'(4 * SampleFraction);
      turned_phase <= carrier_phase_i + {rotation_i, (PhaseWidth - 2)'(0)};
    end
  end

  sw_multiplier #(
      .AWidth     (FreqWidth + 1),
      .BWidth     (MoveWidth),
      .SplitWidth (MoveWidth / 2),
      .ResultLsb  (FreqWidth - PhaseWidth + 10),
      .ResultWidth(PhaseWidth)
  ) u_phase_move (
      .clk_i    (clk_i),
      .a_i      (freq_i),
      .b_i      (move),
      .product_o(correction)
  );

  // Cursor advance and mu for the first header symbol, TOA low part with its borrow
  always_ff @(posedge clk_i) begin
    if (step[0]) begin
      logic signed [OffsetWidth:0] toa_offset;
      advance_o <= StepWidth'((offset >>> SubWidth) + $signed(OffsetWidth'(fetch_offset_i)));
      mu_o <= {offset[SubWidth-1:0], (MuWidth - SubWidth)'(0)};
      toa_offset = ((OffsetWidth + 1)'(offset) - (OffsetWidth + 1)'(4 * SampleFraction - 8)) >>> 4;
      toa_low <= {1'b0, tau_sample_i[LowWidth-ToaFracWidth-1:0], ToaFracWidth'(0)} +
          (LowWidth + 1)'(toa_offset);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step[1]) begin
      toa_o <= {
        tau_sample_i[CountWidth-1:LowWidth-ToaFracWidth] - toa_low[LowWidth], toa_low[LowWidth-1:0]
      };
    end
  end

  // UW frequency estimate. The whole UW's angle sits halfway between its halves, so the phase
  // moves by twice the difference over the 32 symbols between the half centres. The phase takes
  // the walk to the confirming symbol, 31.5/32 of that, and the frequency takes 1/32 per symbol.
  always_ff @(posedge clk_i) begin
    if (step[0]) begin
      half_walk <= estimate_i ? angle_i - first_angle_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step[1]) begin
      logic signed [PhaseWidth:0] walk;
      walk = (PhaseWidth + 1)'(half_walk) <<< 1;
      phase_offset <= angle_i + PhaseWidth'(walk - (walk >>> 6));
      loop_freq_o  <= loop_freq_i + (FreqWidth'(half_walk) <<< 4);
    end
  end

  // Phase in 2^16 per cycle from frequency in 2^24 per cycle and symbol times the move in
  // 1/1024 symbol. The sum is left unregistered because the write-back takes it in the same
  // cycle as the multiplier result.
  assign carrier_phase_o = turned_phase + correction + phase_offset;

endmodule
