// One symbol of one tracked channel into the demodulator pipeline

interface sw_issue_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_pkg::*;
  import sw_ctx_pkg::*;

  logic valid;
  logic [$clog2(NumChannels)-1:0] channel;
  logic first;
  logic flush;
  logic [CountWidth-1:0] base_count;
  sample_t [IssueSamples-1:0] samples;
  acq_result_t init;
  ctx_t ctx;

  modport source(
      output valid,
      output channel,
      output first,
      output flush,
      output base_count,
      output samples,
      output init,
      output ctx
  );

  modport sink(
      input valid,
      input channel,
      input first,
      input flush,
      input base_count,
      input samples,
      input init,
      input ctx
  );

endinterface
