// Per-channel counter events from one unit

interface sw_event_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_pkg::*;

  logic valid;
  logic [$clog2(NumChannels)-1:0] channel;
  event_e kind;

  modport source(output valid, output channel, output kind);
  modport sink(input valid, input channel, input kind);

endinterface
