// Decoded header bits held per channel until frame sync takes them

interface sw_header_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_pkg::*;

  logic [NumChannels-1:0] ready;
  logic [HeaderInfoBits-1:0] bits[NumChannels];
  logic take;
  logic [$clog2(NumChannels)-1:0] take_channel;

  modport decoder(output ready, output bits, input take, input take_channel);
  modport user(input ready, input bits, output take, output take_channel);
  modport monitor(input ready);

endinterface
