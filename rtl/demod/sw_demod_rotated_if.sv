// Derotated interpolants from the CORDIC, one per cycle

interface sw_demod_rotated_if;
  import sw_demod_pkg::*;

  logic valid;
  logic [2:0] index;
  cplx_t value;

  modport source(output valid, output index, output value);
  modport sink(input valid, input index, input value);

endinterface
