// Frame sync context and formats

package sw_fsync_pkg;

  import sw_pkg::*;

  typedef enum logic [2:0] {
    FsPreamble = 3'd0,
    FsHeader   = 3'd1,
    FsWaitHead = 3'd2,
    FsPayload  = 3'd3,
    FsFinal    = 3'd4
  } fsync_state_e;

  // Frame sync state kept between symbols
  typedef struct packed {
    fsync_state_e state;
    logic uw_found;
    logic [15:0] symbol_count;
    logic [15:0] remaining;
    logic slot;
    logic [SoftRingAddrWidth-1:0] header_start;
    logic [ToaWidth-1:0] toa;
    logic [1:0] rotation;
    logic signed [15:0] peak_prev;
    logic signed [15:0] peak_best;
    logic [1:0] peak_phase;
    logic [1:0] peak_rotation;
    header_t header;
    logic signed [31:0] freq_hz;
  } fsync_ctx_t;

endpackage
