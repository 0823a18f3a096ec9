// Assertions on the ACS engine's soft symbol fetch

module sw_vit_acs_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic soft_read,
    input logic capture
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // The ring answers one cycle after a read, so a capture without a read takes stale data
  capture_after_read :
  assert property (capture |-> $past(soft_read) && $past(rst_ni));

endmodule

bind sw_vit_acs sw_vit_acs_chk u_acs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .soft_read(soft_read_o),
    .capture  (capture_q)
);
