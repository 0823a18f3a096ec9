// Per-burst descriptor slots, two per channel, taken in turn

interface sw_descriptor_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_pkg::*;

  logic [NumChannels-1:0] free;
  logic [NumChannels-1:0] next_slot;
  logic allocate;
  logic [$clog2(NumChannels)-1:0] allocate_channel;
  logic write;
  logic [$clog2(NumChannels)-1:0] write_channel;
  logic write_slot;
  descriptor_t write_data;

  modport store(
      output free,
      output next_slot,
      input allocate,
      input allocate_channel,
      input write,
      input write_channel,
      input write_slot,
      input write_data
  );

  modport user(
      input free,
      input next_slot,
      output allocate,
      output allocate_channel,
      output write,
      output write_channel,
      output write_slot,
      output write_data
  );

  modport monitor(input free);

endinterface
