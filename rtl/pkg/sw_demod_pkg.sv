// Timing and carrier recovery context and formats

package sw_demod_pkg;

  import sw_pkg::*;

  localparam int unsigned MuWidth = 16;
  localparam int unsigned PhaseWidth = 16;
  localparam int unsigned InterpWidth = 14;
  localparam int unsigned NumInterp = 5;

  typedef struct packed {
    logic signed [InterpWidth-1:0] q;
    logic signed [InterpWidth-1:0] i;
  } cplx_t;

  // Timing loop state kept between symbols
  typedef struct packed {
    logic [MuWidth-1:0] mu;
    logic signed [23:0] integrator;
  } timing_ctx_t;

  // Carrier loop, lock, amplitude and Es/N0 state kept between symbols
  typedef struct packed {
    logic [PhaseWidth-1:0] phase;
    logic signed [FreqWidth-1:0] freq;
    logic signed [FreqWidth-1:0] integrator;
    logic [15:0] lock_metric;
    logic locked;
    logic [15:0] amplitude;
    logic [7:0] soft_step;
    logic [15:0] symbol_count;
    logic [39:0] moment_abs;
    logic [47:0] moment_square;
  } carrier_ctx_t;

endpackage
