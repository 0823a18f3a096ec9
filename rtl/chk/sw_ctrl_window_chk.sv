// Window sets: retirement of a live window only, commands answered in a fixed time

module sw_ctrl_window_chk #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned ChannelIndexWidth = 5
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         command,
    input logic                         command_done,
    input logic                         pop,
    input logic [ChannelIndexWidth-1:0] pop_channel,
    input logic [      NumChannels-1:0] active,
    input logic [      NumChannels-1:0] next
);

  a_pop_live_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> active[pop_channel]);
  a_command_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) command |-> ##3 command_done);
  a_next_behind_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (next & ~active) == '0);

endmodule

bind sw_window_regs sw_ctrl_window_chk #(
    .NumChannels      (NumChannels),
    .ChannelIndexWidth(ChannelIndexWidth)
) u_window_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .command     (write_i && !write_global_i && (write_index_i == sw_ctrl_pkg::ChWinCmd)),
    .command_done(command_done_o),
    .pop         (window_pop_i),
    .pop_channel (window_pop_channel_i),
    .active      (active_window_o),
    .next        (next_window_o)
);
