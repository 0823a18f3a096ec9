// Soft symbols into the per-channel soft rings, and the room left in them

interface sw_soft_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_pkg::*;

  logic valid;
  logic [$clog2(NumChannels)-1:0] channel;
  soft_t data;
  logic [NumChannels-1:0] room;

  modport writer(output valid, output channel, output data, input room);
  modport ring(input valid, input channel, input data, output room);
  modport monitor(input room);

endinterface
