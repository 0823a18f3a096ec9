// Assertions on the acquisition unit

module sw_acq_chk #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned SettleCycles = 2,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels)
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input sw_pkg::mode_e                                   mode              [NumChannels],
    input logic          [                NumChannels-1:0] sample_ready,
    input logic                                            pull_valid,
    input logic                                            pull_ready,
    input logic          [          ChannelIndexWidth-1:0] pull_channel,
    input logic                                            update_valid,
    input logic          [          ChannelIndexWidth-1:0] update_channel,
    input sw_pkg::mode_e                                   update_mode,
    input logic                                            window_pop,
    input logic          [          ChannelIndexWidth-1:0] window_pop_channel,
    input logic          [                NumChannels-1:0] window_valid,
    input logic          [                NumChannels-1:0] busy,
    input logic          [                NumChannels-1:0] waiting,
    input logic                                            entry_valid,
    input logic          [          ChannelIndexWidth-1:0] entry_channel,
    input logic                                            result_valid,
    input logic          [          ChannelIndexWidth-1:0] result_channel,
    input logic                                            result_fifo_ready,
    input logic                                            outcome_push,
    input logic                                            outcome_fifo_ready,
    input logic                                            discard_push,
    input logic                                            discard_fifo_ready,
    input logic                                            fft_push,
    input logic                                            fft_fifo_ready,
    input logic          [                NumChannels-1:0] window_new,
    input logic          [                NumChannels-1:0] window_seen,
    input logic                                            step_valid,
    input logic                                            step_sample,
    input sw_pkg::mode_e                                   step_mode,
    input logic                                            step_control,
    input logic          [                            1:0] group_position,
    input logic          [sw_acq_pkg::GroupCountWidth-1:0] group_count,
    input logic                                            armed_before,
    input logic                                            armed_after,
    input logic                                            state_write,
    input logic          [  sw_acq_pkg::ShortSumWidth-1:0] short_sum,
    input logic          [     sw_pkg::ThresholdWidth-1:0] threshold,
    input logic                                            long_average_zero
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

  // Hold-off ends exactly at the fourth or a later group whose S is below half the threshold
  logic holdoff_step;
  logic holdoff_group;

  assign holdoff_step = step_valid && step_sample && !step_control && (step_mode == ModeSearch)
      && !armed_before;
  assign holdoff_group = (group_position == 2'd3)
      && (group_count >= sw_acq_pkg::GroupCountWidth'(sw_acq_pkg::HoldOffGroups - 1))
      && ((short_sum >> (2 + sw_pkg::EnergyShortShift))
          < sw_acq_pkg::ShortSumWidth'(threshold >> 1));

  holdoff_end_rule :
  assert property (holdoff_step && state_write && armed_after |-> holdoff_group);
  holdoff_end_taken :
  assert property (holdoff_step && holdoff_group |-> state_write && armed_after);
  holdoff_end_clears_long_average :
  assert property (holdoff_step && state_write && armed_after |-> long_average_zero);

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    one_update_per_change :
    assert property (update_valid && (update_channel == channel) |=>
        !(update_valid && (update_channel == channel)) [* SettleCycles + 1]);
    waiting_in_acquire :
    assert property (waiting[channel] |-> mode[channel] == ModeAcquire);
    new_window_unseen :
    assert property (window_new[channel] |=> !window_seen[channel]);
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
    .entry_channel(entry.channel),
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
    .step_valid(stage_valid[Stages-1]),
    .step_sample(current.kind == StepSample),
    .step_mode(current.view.mode),
    .step_control(current.view.fresh || current.view.overflow || current.view.disable_request),
    .group_position(current.state.group_position),
    .group_count(current.state.group_count),
    .armed_before(current.state.armed),
    .armed_after(next_state.armed),
    .state_write(decide_state_write),
    .short_sum(current.short_sum),
    .threshold(current.view.threshold),
    .long_average_zero(next_state.long_average == '0)
);
