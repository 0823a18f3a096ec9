// Interpolants from the Farrow filter to the CORDIC, one per cycle with their NCO phase, and the
// occasional block sum whose angle the CORDIC measures

interface sw_demod_interp_if;
  import sw_demod_pkg::*;

  logic valid;
  logic vector;
  logic [2:0] index;
  logic signed [FarrowWidth-1:0] i;
  logic signed [FarrowWidth-1:0] q;
  logic [CordicPhaseWidth-1:0] phase;

  modport source(output valid, output vector, output index, output i, output q, output phase);
  modport sink(input valid, input vector, input index, input i, input q, input phase);

endinterface
