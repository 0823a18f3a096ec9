// Assertions on the counter fold pipeline

module sw_ctrl_counters_chk #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned NumCounters = 9,
    parameter int unsigned PendingWidth = 8,
    parameter int unsigned MaxHits = 3
) (
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic [NumChannels-1:0][NumCounters-1:0][PendingWidth-1:0] pending_i,
    input logic                                                      fold_i,
    input logic                                                      counter_read_i
);

  localparam int unsigned PendingLimit = (1 << PendingWidth) - 1 - MaxHits;

  // No pending count can wrap with the next cycle's events
  logic pending_in_range;

  always_comb begin
    pending_in_range = 1'b1;
    for (int ch = 0; ch < NumChannels; ch++) begin
      for (int index = 0; index < NumCounters; index++) begin
        if (int'(pending_i[ch][index]) > int'(PendingLimit)) begin
          pending_in_range = 1'b0;
        end
      end
    end
  end

  a_pending_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_in_range);

  // Counter reads leave the scanner most cycles
  a_reads_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counter_read_i |=> fold_i);

  c_counter_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counter_read_i);

endmodule

bind sw_counters sw_ctrl_counters_chk #(
    .NumChannels (NumChannels),
    .NumCounters (sw_ctrl_pkg::NumCounters),
    .PendingWidth(PendingWidth),
    .MaxHits     (MaxHits)
) u_ctrl_counters_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pending_i     (pending),
    .fold_i        (fold),
    .counter_read_i(counter_read)
);
