// Demodulator context and the records that pass along its pipeline

package sw_ctx_pkg;

  import sw_pkg::*;
  import sw_demod_pkg::*;
  import sw_fsync_pkg::*;

  typedef struct packed {
    fsync_ctx_t   fsync;
    carrier_ctx_t carrier;
    timing_ctx_t  timing;
  } ctx_t;

  localparam int unsigned CtxWidth = $bits(ctx_t);

  // Where and how the channel is fetched on its next issue
  typedef struct packed {
    logic [StepWidth-1:0] advance;
    logic [2:0] fetch_offset;
    logic [StepWidth-1:0] need;
  } step_t;

  // Record from carrier recovery to frame sync, one per issued symbol
  typedef struct packed {
    logic first;
    logic flush;
    logic [CountWidth-1:0] base_count;
    logic [CountWidth+MuWidth-1:0] tau_position;
    cplx_t [NumInterp-1:0] interp;
    logic [NcoWidth-1:0] phase_tau;
    soft_t decision;
    logic locked;
    logic signed [EsN0Width-1:0] esn0;
    step_t step;
    reference_seed_t seed;
    logic early_load;
    logic level_restart;
    acq_result_t init;
    ctx_t ctx;
  } symbol_t;

endpackage
