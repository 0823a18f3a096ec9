// Assertions on the peak search

module sw_acq_peak_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid,
    input logic stage1_valid,
    input logic frame_done,
    input logic busy
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Post-processing must finish before the next frame, which can follow 128 cycles later
  post_done_in_time :
  assert property (frame_done |-> !busy);

  // A bin enters the pipeline only from a valid input, never straight out of reset
  stage_from_input :
  assert property (stage1_valid |-> $past(in_valid) && $past(rst_ni));

endmodule

bind sw_acq_peak sw_acq_peak_chk u_peak_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid    (in_valid_i),
    .stage1_valid(stage1_valid),
    .frame_done  (frame_done),
    .busy        (busy_o)
);
