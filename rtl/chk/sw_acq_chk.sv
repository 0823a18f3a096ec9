// Assertions on the acquisition unit

module sw_acq_chk #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned SettleCycles = 2,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input sw_pkg::mode_e                         mode              [NumChannels],
    input logic          [      NumChannels-1:0] sample_ready,
    input logic                                  pull_valid,
    input logic                                  pull_ready,
    input logic          [ChannelIndexWidth-1:0] pull_channel,
    input logic                                  update_valid,
    input logic          [ChannelIndexWidth-1:0] update_channel,
    input sw_pkg::mode_e                         update_mode,
    input logic                                  window_pop,
    input logic          [ChannelIndexWidth-1:0] window_pop_channel,
    input logic          [      NumChannels-1:0] window_valid,
    input logic          [      NumChannels-1:0] busy,
    input logic          [      NumChannels-1:0] waiting,
    input logic                                  entry_valid,
    input logic          [ChannelIndexWidth-1:0] entry_channel,
    input logic                                  result_valid,
    input logic          [ChannelIndexWidth-1:0] result_channel,
    input logic                                  result_fifo_ready,
    input logic                                  outcome_push,
    input logic                                  outcome_fifo_ready,
    input logic                                  discard_push,
    input logic                                  discard_fifo_ready,
    input logic                                  fft_push,
    input logic                                  fft_fifo_ready,
    input logic          [      NumChannels-1:0] window_new,
    input logic          [      NumChannels-1:0] window_seen,
    input logic          [      NumChannels-1:0] window_cancel,
    input logic          [      NumChannels-1:0] chained
);

  import sw_pkg::*;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Queues never overflow
  fft_queue_room :
  assert property (fft_push |-> fft_fifo_ready);
  result_queue_room :
  assert property (result_valid |-> result_fifo_ready);
  outcome_queue_room :
  assert property (outcome_push |-> outcome_fifo_ready);
  discard_queue_room :
  assert property (discard_push |-> discard_fifo_ready);

  // Pull handshake
  pull_of_ready_channel :
  assert property (pull_valid |-> sample_ready[pull_channel]);
  pull_held :
  assert property (pull_valid && !pull_ready |=> pull_valid && $stable(pull_channel));

  // One step per channel, and updates only from search and acquire
  step_of_busy_channel :
  assert property (entry_valid |-> busy[entry_channel]);
  update_from_search_or_acquire :
  assert property (update_valid |->
      (mode[update_channel] == ModeSearch) || (mode[update_channel] == ModeAcquire));
  track_from_acquire :
  assert property (update_valid && (update_mode == ModeTrack) |->
      mode[update_channel] == ModeAcquire);
  result_for_waiting_channel :
  assert property (result_valid |-> waiting[result_channel]);
  pop_of_armed_window :
  assert property (window_pop |-> window_valid[window_pop_channel]);

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    one_update_per_change :
    assert property (update_valid && (update_channel == channel) |=>
        !(update_valid && (update_channel == channel)) [* SettleCycles + 1]);
    waiting_in_acquire :
    assert property (waiting[channel] |-> mode[channel] == ModeAcquire);
    new_window_unseen :
    assert property (window_new[channel] |=> !window_seen[channel]);
    cancel_ends_chain :
    assert property (window_cancel[channel] |=> !chained[channel]);
  end

endmodule

bind sw_acq sw_acq_chk #(
    .NumChannels (NumChannels),
    .SettleCycles(SettleCycles)
) u_acq_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mode(acq.mode),
    .sample_ready(acq.sample_ready),
    .pull_valid(acq.pull_valid),
    .pull_ready(acq.pull_ready),
    .pull_channel(acq.pull_channel),
    .update_valid(acq.update_valid),
    .update_channel(acq.update_channel),
    .update_mode(acq.update_mode),
    .window_pop(cfg.window_pop),
    .window_pop_channel(cfg.window_pop_channel),
    .window_valid(window_valid),
    .busy(busy),
    .waiting(waiting),
    .entry_valid(entry_valid),
    .entry_channel(entry_channel),
    .result_valid(result_valid),
    .result_channel(result_channel),
    .result_fifo_ready(result_fifo_ready),
    .outcome_push(outcome_push),
    .outcome_fifo_ready(outcome_fifo_ready),
    .discard_push(discard_push),
    .discard_fifo_ready(discard_fifo_ready),
    .fft_push(fft_push),
    .fft_fifo_ready(fft_fifo_ready),
    .window_new(window_new),
    .window_seen(window_seen),
    .window_cancel(window_cancel),
    .chained(chained)
);
