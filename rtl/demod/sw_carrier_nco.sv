// Carrier NCO projection. The phase at tau is the stored phase plus one symbol of the total
// frequency (coarse plus loop), and each interpolant gets that phase plus a quarter symbol of
// frequency per sample away from tau. The stages run freely on inputs held for the symbol.

module sw_carrier_nco
  import sw_pkg::*;
  import sw_demod_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               advance_i,
    input  logic        [        NcoWidth-1:0] phase_i,
    input  logic signed [       FreqWidth-1:0] coarse_freq_i,
    input  logic signed [       FreqWidth-1:0] freq_i,
    output logic        [        NcoWidth-1:0] phase_tau_o,
    output logic        [CordicPhaseWidth-1:0] phases_o     [NumInterp]
);

  logic [NcoWidth-1:0] phase;
  logic advance;
  logic signed [FreqWidth-1:0] total_freq;
  logic [NcoWidth-1:0] quarter;
  logic [NcoWidth-1:0] half;
  logic [NcoWidth-1:0] three_quarter;

  // Total frequency
  always_ff @(posedge clk_i) begin
    phase <= phase_i;
    advance <= advance_i;
    total_freq <= coarse_freq_i + freq_i;
  end

  // Phase at tau and the per-sample steps
  always_ff @(posedge clk_i) begin
    phase_tau_o <= advance ? phase + NcoWidth'(total_freq) : phase;
    quarter <= NcoWidth'(total_freq >>> 2);
    half <= NcoWidth'(total_freq >>> 1);
    three_quarter <= NcoWidth'(total_freq >>> 1) + NcoWidth'(total_freq >>> 2);
  end

  // Phase of each interpolant, tau - T/4 to tau + 3T/4
  always_ff @(posedge clk_i) begin
    logic [NcoWidth-1:0] offset[NumInterp];
    offset[0] = -quarter;
    offset[1] = '0;
    offset[2] = quarter;
    offset[3] = half;
    offset[4] = three_quarter;
    for (int index = 0; index < NumInterp; index++) begin
      phases_o[index] <= CordicPhaseWidth'((phase_tau_o + offset[index]) >> (NcoWidth - CordicPhaseWidth));
    end
  end

endmodule
