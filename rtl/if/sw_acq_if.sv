// Search and acquisition access to the channel table and sample rings

interface sw_acq_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_pkg::*;

  localparam int unsigned ChannelIndexWidth = $clog2(NumChannels);

  // Channel table, as seen by the search and acquire writer
  mode_e mode[NumChannels];
  logic [NumChannels-1:0] sample_ready;
  logic [NumChannels-1:0] fresh;
  logic [NumChannels-1:0] rearm_wait;
  logic [NumChannels-1:0] rearm_known;
  logic [CountWidth-1:0] rearm_at[NumChannels];
  logic [NumChannels-1:0] disable_request;
  logic [NumChannels-1:0] overflow;

  // Sample pull at the cursor, the cursor advances on acceptance
  logic pull_valid;
  logic pull_ready;
  logic [ChannelIndexWidth-1:0] pull_channel;

  // Pulled sample, a fixed number of cycles after acceptance
  logic sample_valid;
  logic [ChannelIndexWidth-1:0] sample_channel;
  sample_t sample;
  logic [CountWidth-1:0] sample_count;

  // Mode update by acquisition
  logic update_valid;
  logic [ChannelIndexWidth-1:0] update_channel;
  mode_e update_mode;
  logic update_flush;
  acq_result_t update_result;

  modport ingest(
      output mode,
      output sample_ready,
      output fresh,
      output rearm_wait,
      output rearm_known,
      output rearm_at,
      output disable_request,
      output overflow,
      input pull_valid,
      output pull_ready,
      input pull_channel,
      output sample_valid,
      output sample_channel,
      output sample,
      output sample_count,
      input update_valid,
      input update_channel,
      input update_mode,
      input update_flush,
      input update_result
  );

  modport acq(
      input mode,
      input sample_ready,
      input fresh,
      input rearm_wait,
      input rearm_known,
      input rearm_at,
      input disable_request,
      input overflow,
      output pull_valid,
      input pull_ready,
      output pull_channel,
      input sample_valid,
      input sample_channel,
      input sample,
      input sample_count,
      output update_valid,
      output update_channel,
      output update_mode,
      output update_flush,
      output update_result
  );

endinterface
