// Assertions on the peak search

module sw_acq_peak_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic frame_done,
    input logic busy
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Post-processing must finish before the next frame, which can follow 128 cycles later
  post_done_in_time :
  assert property (frame_done |-> !busy);

endmodule

bind sw_acq_peak sw_acq_peak_chk u_peak_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .frame_done(frame_done),
    .busy      (busy_o)
);
