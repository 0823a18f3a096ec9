// Derotated interpolants from the CORDIC, one per cycle, and measured angles

interface sw_demod_rotated_if;
  import sw_demod_pkg::*;

  logic valid;
  logic [2:0] index;
  cplx_t value;
  logic signed [AngleWidth-1:0] angle;

  modport source(output valid, output index, output value, output angle);
  modport sink(input valid, input index, input value, input angle);

endinterface
