// Assertions on the byte stream as the Reed-Solomon input stage counts it

module sw_rs_syndrome_chk
  import sw_pkg::DepthWidth;
#(
    parameter int unsigned MaxDepth = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  in_valid_i,
    input logic                  in_marker_i,
    input logic                  in_first_i,
    input logic                  in_t8_i,
    input logic [           7:0] in_kprime_i,
    input logic [DepthWidth-1:0] in_depth_m1_i,
    input logic                  issue_i,
    input logic                  is_byte_i,
    input logic                  start_i,
    input logic                  last_i,
    input logic                  counted_end_i,
    input logic                  receiving_i,
    input logic                  correction_stall_i,
    input logic                  forward_newest_i,
    input logic                  forward_older_i,
    input logic                  abort_i
);

  // Header of a burst's first byte
  a_header_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_first_i && !in_marker_i |->
      in_kprime_i != '0 && in_kprime_i <= (in_t8_i ? 8'd239 : 8'd223) &&
      int'(in_depth_m1_i) < MaxDepth);

  // The last flag falls on the byte the counters expect
  a_last_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && is_byte_i |-> last_i == counted_end_i);

  a_byte_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_i && is_byte_i && !start_i |-> receiving_i);

  c_correction_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) correction_stall_i);

  c_forward_newest :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_newest_i);

  c_forward_older :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_older_i);

  c_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_i && abort_i);

  a_first_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i && start_i |-> !receiving_i);

endmodule

bind sw_rs_syndrome sw_rs_syndrome_chk #(
    .MaxDepth(MaxDepth)
) u_rs_syndrome_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(in_valid_i),
    .in_marker_i(in_marker_i),
    .in_first_i(in_first_i),
    .in_t8_i(in_t8_i),
    .in_kprime_i(in_kprime_i),
    .in_depth_m1_i(in_depth_m1_i),
    .issue_i(issue),
    .is_byte_i(is_byte),
    .start_i(start),
    .last_i(head.last),
    .counted_end_i(codeword_wrap && (position == last_position)),
    .receiving_i(receiving_q[head.channel]),
    .correction_stall_i(head_valid && word_end && correction_read_i),
    .forward_newest_i(s2_valid && !s2_init && s3_valid && s3_row == s2_row),
    .forward_older_i(s2_valid && !s2_init && !(s3_valid && s3_row == s2_row) && s4_valid &&
                     s4_row == s2_row),
    .abort_i(abort)
);
