// Decoded bytes and burst markers from the Viterbi decoder to the RS decoder

interface sw_byte_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_pkg::*;

  logic valid;
  logic ready;
  logic [$clog2(NumChannels)-1:0] channel;
  logic slot;
  logic marker;
  status_e status;
  logic first;
  logic last;
  logic [7:0] data;
  header_t header;
  logic [NumChannels-1:0] slot_free;

  modport source(
      output valid,
      input ready,
      output channel,
      output slot,
      output marker,
      output status,
      output first,
      output last,
      output data,
      output header,
      input slot_free
  );

  modport sink(
      input valid,
      output ready,
      input channel,
      input slot,
      input marker,
      input status,
      input first,
      input last,
      input data,
      input header,
      output slot_free
  );

endinterface
