// Decoder work posted by frame sync, always accepted. A post refers to the soft symbols
// written before it or in the same cycle.

interface sw_post_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_pkg::*;

  typedef enum logic [1:0] {
    PostHeader = 2'd0,
    PostBurst  = 2'd1,
    PostMarker = 2'd2,
    PostAbort  = 2'd3
  } post_e;

  logic valid;
  post_e kind;
  logic [$clog2(NumChannels)-1:0] channel;
  logic slot;
  logic [15:0] symbols;
  header_t header;
  status_e status;

  modport source(
      output valid,
      output kind,
      output channel,
      output slot,
      output symbols,
      output header,
      output status
  );

  modport sink(
      input valid,
      input kind,
      input channel,
      input slot,
      input symbols,
      input header,
      input status
  );

endinterface
