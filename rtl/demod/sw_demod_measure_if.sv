// All five derotated interpolants of one symbol, held until the next symbol completes

interface sw_demod_measure_if;
  import sw_demod_pkg::*;

  logic valid;
  cplx_t [NumInterp-1:0] interp;

  modport source(output valid, output interp);
  modport sink(input valid, input interp);

endinterface
