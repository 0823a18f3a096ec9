// Retirement of one symbol: the channel's context and its next fetch

interface sw_writeback_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_pkg::*;
  import sw_ctx_pkg::*;

  logic valid;
  logic [$clog2(NumChannels)-1:0] channel;
  ctx_t ctx;
  mode_e mode;
  step_t step;
  logic flush;
  logic rearm_wait;
  logic rearm_known;
  logic [CountWidth-1:0] rearm_at;
  logic wait_header;
  logic wait_descriptor;

  modport source(
      output valid,
      output channel,
      output ctx,
      output mode,
      output step,
      output flush,
      output rearm_wait,
      output rearm_known,
      output rearm_at,
      output wait_header,
      output wait_descriptor
  );

  modport sink(
      input valid,
      input channel,
      input ctx,
      input mode,
      input step,
      input flush,
      input rearm_wait,
      input rearm_known,
      input rearm_at,
      input wait_header,
      input wait_descriptor
  );

endinterface
