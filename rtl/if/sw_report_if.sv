// Finished bursts from the RS decoder, and the formatter's access to payload slots

interface sw_report_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_pkg::*;

  localparam int unsigned SlotAddrWidth = DepthWidth + $clog2(SlotWordsPerCodeword);

  // Finished burst
  logic valid;
  logic ready;
  logic [$clog2(NumChannels)-1:0] channel;
  logic slot;
  status_e status;
  logic [MaxDepth-1:0][7:0] corrected;

  // Payload slot read, one word per accepted request, data in order
  logic read_valid;
  logic read_ready;
  logic [$clog2(NumChannels)-1:0] read_channel;
  logic [SlotAddrWidth-1:0] read_address;
  logic data_valid;
  logic [63:0] data;

  // Payload slot free again
  logic release_valid;
  logic [$clog2(NumChannels)-1:0] release_channel;

  modport decoder(
      output valid,
      input ready,
      output channel,
      output slot,
      output status,
      output corrected,
      input read_valid,
      output read_ready,
      input read_channel,
      input read_address,
      output data_valid,
      output data,
      input release_valid,
      input release_channel
  );

  modport formatter(
      input valid,
      output ready,
      input channel,
      input slot,
      input status,
      input corrected,
      output read_valid,
      input read_ready,
      output read_channel,
      output read_address,
      input data_valid,
      input data,
      output release_valid,
      output release_channel
  );

endinterface
