// Assertions on the acquisition step pipeline

module sw_acq_step_chk (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            step_valid,
    input logic                                            step_sample,
    input sw_pkg::mode_e                                   step_mode,
    input logic                                            step_control,
    input logic          [                            1:0] group_position,
    input logic          [sw_acq_pkg::GroupCountWidth-1:0] group_count,
    input logic                                            armed_before,
    input logic                                            known_before,
    input logic                                            armed_after,
    input logic                                            state_write,
    input logic          [  sw_acq_pkg::ShortSumWidth-1:0] short_sum,
    input logic          [     sw_pkg::ThresholdWidth-1:0] threshold,
    input logic                                            long_average_zero,
    input logic                                            held,
    input logic                                            rearmed,
    input logic          [         sw_pkg::CountWidth-1:0] count,
    input logic          [         sw_pkg::CountWidth-1:0] rearm_at,
    input logic                                            detect,
    input logic          [                            1:0] group_position_after
);

  import sw_pkg::*;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic search_sample;

  assign search_sample = step_valid && step_sample && !step_control && (step_mode == ModeSearch);

  // Energy hold-off ends exactly at the fourth or a later group whose S is below half the threshold
  logic holdoff_step;
  logic holdoff_group;

  assign holdoff_step = search_sample && !armed_before && !known_before;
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

  // A hold-off to a known sample restarts the detector exactly at the first sample at or after
  // rearm_at, and no group ends it earlier
  rearm_at_reached :
  assert property (search_sample && rearmed |-> held && (count >= rearm_at));
  rearm_taken :
  assert property (search_sample && held && (count >= rearm_at) |-> rearmed);
  rearm_restarts_detector :
  assert property (search_sample && rearmed |->
      state_write && armed_after && long_average_zero && (group_position_after == 2'd1));
  known_hold_kept :
  assert property (search_sample && held && !rearmed |-> state_write && !armed_after);
  detect_only_armed :
  assert property (step_valid && detect |-> armed_before);

endmodule

bind sw_acq_step sw_acq_step_chk u_step_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .step_valid(stage_valid[Stages-1]),
    .step_sample(current.kind == StepSample),
    .step_mode(current.view.mode),
    .step_control(current.view.fresh || current.view.overflow || current.view.disable_request),
    .group_position(current.state.group_position),
    .group_count(current.state.group_count),
    .armed_before(current.state.armed),
    .known_before(current.state.rearm_known),
    .armed_after(next_state.armed),
    .state_write(decide_state_write),
    .short_sum(current.short_sum),
    .threshold(current.view.threshold),
    .long_average_zero(next_state.long_average == '0),
    .held(current.held),
    .rearmed(current.rearmed),
    .count(current.count),
    .rearm_at(current.view.rearm_at),
    .detect(decide_detect),
    .group_position_after(next_state.group_position)
);
