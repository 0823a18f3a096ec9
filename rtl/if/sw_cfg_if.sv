// Channel configuration, windows and channel status between registers and the datapath

interface sw_cfg_if #(
    parameter int unsigned NumChannels = sw_pkg::BuildChannels
);
  import sw_pkg::*;

  typedef struct packed {
    logic valid;
    logic free_run;
    logic [CountWidth-1:0] open_at;
    logic [CountWidth-1:0] close_at;
  } window_t;

  // Configuration
  logic [NumChannels-1:0] enable;
  logic [SymRateWidth-1:0] sym_rate[NumChannels];
  logic [1:0] uw_select[NumChannels];
  logic [AcqRangeWidth-1:0] acq_range[NumChannels];
  logic [ThresholdWidth-1:0] threshold[NumChannels];

  // Active window, its view for one channel a cycle after the request, and its retirement.
  // window_new pulses when a command puts a window into the active set, window_cancel on CANCEL.
  logic [NumChannels-1:0] window_valid;
  logic [NumChannels-1:0] window_new;
  logic [NumChannels-1:0] window_cancel;
  logic [$clog2(NumChannels)-1:0] window_read_channel;
  window_t window_view;
  logic [WindowTagWidth-1:0] window_view_tag;
  logic window_pop;
  logic [$clog2(NumChannels)-1:0] window_pop_channel;
  logic [WindowTagWidth-1:0] window_pop_tag;
  logic window_pop_discarded;

  // Channel status
  mode_e mode[NumChannels];
  logic [CountWidth-1:0] sample_count[NumChannels];
  logic stray_sample;

  modport regs(
      output enable,
      output sym_rate,
      output uw_select,
      output acq_range,
      output threshold,
      output window_valid,
      output window_new,
      output window_cancel,
      input window_read_channel,
      output window_view,
      output window_view_tag,
      input window_pop,
      input window_pop_channel,
      input window_pop_tag,
      input window_pop_discarded,
      input mode,
      input sample_count,
      input stray_sample
  );

  modport ingest(input enable, output mode, output sample_count, output stray_sample);

  modport acq(
      input enable,
      input sym_rate,
      input uw_select,
      input acq_range,
      input threshold,
      input window_valid,
      input window_new,
      input window_cancel,
      output window_read_channel,
      input window_view,
      input window_view_tag,
      output window_pop,
      output window_pop_channel,
      output window_pop_tag,
      output window_pop_discarded
  );

endinterface
