// Assertions on the spectrum engine

module sw_acq_spectrum_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic start_frame,
    input logic tag_ready,
    input logic fft_valid,
    input logic tag_valid
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); tag_room :
  assert property (start_frame |-> tag_ready);
  frame_has_tag :
  assert property (fft_valid |-> tag_valid);

endmodule

bind sw_acq_spectrum sw_acq_spectrum_chk u_spectrum_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_frame(start_frame),
    .tag_ready  (tag_ready),
    .fft_valid  (fft_valid),
    .tag_valid  (tag_valid)
);
