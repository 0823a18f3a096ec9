// Demodulated symbol from carrier recovery to frame sync

interface sw_symbol_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_ctx_pkg::*;

  logic valid;
  logic [$clog2(NumChannels)-1:0] channel;
  symbol_t symbol;

  modport source(output valid, output channel, output symbol);
  modport sink(input valid, input channel, input symbol);

endinterface
