// Assertions on the acquisition step pipeline

module sw_acq_step_chk (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      step_valid,
    input logic                                      step_active,
    input logic                                      step_sample,
    input logic                                      step_result,
    input sw_pkg::mode_e                             step_mode,
    input logic                                      fresh,
    input logic                                      overflow,
    input logic                                      disable_request,
    input logic                                      rearm_wait,
    input logic                                      rearm_known,
    input logic                                      state_write,
    input logic                                      held_before,
    input logic                                      held_after,
    input logic                                      pending_before,
    input logic                                      pending_after,
    input logic          [sw_acq_pkg::LongWidth-1:0] long_average_before,
    input logic          [sw_acq_pkg::LongWidth-1:0] long_average_after,
    input logic          [                      1:0] group_position_after,
    input logic                                      held,
    input logic                                      rearmed,
    input logic          [   sw_pkg::CountWidth-1:0] count,
    input logic          [   sw_pkg::CountWidth-1:0] rearm_at,
    input logic                                      in_window,
    input logic                                      chained_before,
    input logic                                      chained_after,
    input logic                                      detect
);

  import sw_pkg::*;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic control;
  logic search_sample;
  logic fresh_step;
  logic unknown_return;
  logic drop_step;

  assign control = fresh || overflow || disable_request;
  assign search_sample = step_valid && step_sample && !control && (step_mode == ModeSearch);
  assign fresh_step = step_valid && step_active && !step_result && !disable_request && !overflow
      && fresh;
  assign unknown_return = rearm_wait && !rearm_known;
  assign drop_step = step_valid && step_active && !disable_request && overflow;

  // The state RAM changes only for channels in search and acquire
  write_only_active :
  assert property (state_write |-> step_valid && step_active);

  // A return after a burst of unknown length keeps the detector as the FFT window left it, and
  // every other return starts it from zero
  unknown_return_keeps_state :
  assert property (fresh_step && unknown_return |-> !state_write && (chained_after == chained_before));
  known_return_restarts :
  assert property (fresh_step && !unknown_return |->
      state_write && (long_average_after == '0) && !pending_after && (group_position_after == 2'd0)
      && (held_after == rearm_wait) && !chained_after);

  // A failed peak test leaves the state alone
  failed_link_keeps_state :
  assert property (step_valid && step_active && step_result && !disable_request && !overflow |->
      !state_write && (chained_after == chained_before));

  // Dropped samples restart the groups only
  drop_keeps_detector :
  assert property (drop_step |->
      state_write && (long_average_after == long_average_before)
      && (pending_after == pending_before) && (held_after == held_before)
      && (group_position_after == 2'd0));
  drop_in_acquire_ends_chain :
  assert property (drop_step && (step_result || (step_mode == ModeAcquire)) |-> !chained_after);

  // A pending detection is taken at the next sample searched, inside the window or right after a
  // failed link, and nowhere else
  pending_taken :
  assert property (search_sample && pending_before && (in_window || chained_before) |-> detect);
  detect_rule :
  assert property (step_valid && detect |->
      search_sample && pending_before && (in_window || chained_before) && !held_before);
  chain_only_at_first_sample :
  assert property (search_sample |-> chained_after == detect);

  // A hold-off to a known sample restarts the detector exactly at the first sample at or after
  // rearm_at, and no group ends it earlier
  rearm_at_reached :
  assert property (search_sample && rearmed |-> held && (count >= rearm_at));
  rearm_taken :
  assert property (search_sample && held && (count >= rearm_at) |-> rearmed);
  rearm_restarts_detector :
  assert property (search_sample && rearmed |->
      state_write && !held_after && (long_average_after == '0) && (group_position_after == 2'd1));
  known_hold_kept :
  assert property (search_sample && held && !rearmed |-> state_write && held_after);
  no_pending_while_held :
  assert property (state_write && held_after |-> !pending_after);

endmodule

bind sw_acq_step sw_acq_step_chk u_step_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .step_valid(stage_valid[Stages-1]),
    .step_active(active),
    .step_sample(current.kind == StepSample),
    .step_result(current.kind == StepResult),
    .step_mode(current.view.mode),
    .fresh(current.view.fresh),
    .overflow(current.view.overflow),
    .disable_request(current.view.disable_request),
    .rearm_wait(current.view.rearm_wait),
    .rearm_known(current.view.rearm_known),
    .state_write(decide_state_write),
    .held_before(current.state.held),
    .held_after(next_state.held),
    .pending_before(current.state.pending),
    .pending_after(next_state.pending),
    .long_average_before(current.state.long_average),
    .long_average_after(next_state.long_average),
    .group_position_after(next_state.group_position),
    .held(current.held),
    .rearmed(current.rearmed),
    .count(current.count),
    .rearm_at(current.view.rearm_at),
    .in_window(in_window),
    .chained_before(chained),
    .chained_after(decide_chained),
    .detect(decide_detect)
);
