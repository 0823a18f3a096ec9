// Window sets: retirement of a live window only, commands answered in a fixed time and spaced,
// no read of a window RAM word before its first write or while it is written

module sw_ctrl_window_chk #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned ChannelIndexWidth = 5
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         command,
    input logic                         command_done,
    input logic                         pop_accepted,
    input logic [ChannelIndexWidth-1:0] pop_channel,
    input logic [      NumChannels-1:0] active,
    input logic [      NumChannels-1:0] next,
    input logic                         ram_read,
    input logic [  ChannelIndexWidth:0] ram_read_address,
    input logic                         ram_write,
    input logic [  ChannelIndexWidth:0] ram_write_address
);

  // Words written since reset
  logic [2*NumChannels-1:0] written;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written <= '0;
    end else if (ram_write) begin
      written[ram_write_address] <= 1'b1;
    end
  end

  a_pop_live_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_accepted |-> active[pop_channel]);
  a_command_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) command |-> ##3 command_done);
  a_commands_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      command_done |=> !command_done ##1 !command_done ##1 !command_done);
  a_next_behind_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (next & ~active) == '0);
  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read |-> written[ram_read_address]);
  a_no_read_of_written_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_read && ram_write |-> ram_read_address != ram_write_address);

endmodule

bind sw_window_regs sw_ctrl_window_chk #(
    .NumChannels      (NumChannels),
    .ChannelIndexWidth(ChannelIndexWidth)
) u_window_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .command          (write_i && !write_global_i && (write_index_i == sw_ctrl_pkg::ChWinCmd)),
    .command_done     (command_done_o),
    .pop_accepted     (window_pop_accepted_o),
    .pop_channel      (window_pop_channel_i),
    .active           (active_window_o),
    .next             (next_window_o),
    .ram_read         (view_read),
    .ram_read_address (view_address),
    .ram_write        (|fill),
    .ram_write_address(fill_address)
);
