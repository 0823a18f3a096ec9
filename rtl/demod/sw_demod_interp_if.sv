// Interpolants from the Farrow filter to the CORDIC, one per cycle with their NCO phase

interface sw_demod_interp_if;
  import sw_demod_pkg::*;

  logic valid;
  logic [2:0] index;
  logic signed [FarrowWidth-1:0] i;
  logic signed [FarrowWidth-1:0] q;
  logic [CordicPhaseWidth-1:0] phase;

  modport source(output valid, output index, output i, output q, output phase);
  modport sink(input valid, input index, input i, input q, input phase);

endinterface
