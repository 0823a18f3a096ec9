// Assertions on the Chien search decisions

module sw_rs_chien_chk
  import sw_pkg::*;
  import sw_rs_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     decide_i,
    input logic                     decision_valid_i,
    input logic                     decision_take_i,
    input logic                     decision_success_i,
    input logic [  LengthWidth-1:0] decision_count_i,
    input logic [FixIndexWidth-1:0] decision_fixes_i,
    input logic                     decision_t8_i,
    input logic                     start_i,
    input logic [              1:0] buffer_busy_i,
    input logic                     next_buffer_i,
    input logic                     c4_valid_i,
    input logic                     c4_last_i,
    input logic                     c4_buffer_i,
    input logic                     fix_write_i
);

  // A codeword is delivered as correct only if it decoded within t
  a_success_within_t :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decision_valid_i && decision_success_i |->
      decision_count_i <= (decision_t8_i ? LengthWidth'(RsTMax / 2) : LengthWidth'(RsTMax)) &&
      LengthWidth'(decision_fixes_i) <= decision_count_i);

  a_decision_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide_i |-> !decision_valid_i || decision_take_i);

  a_buffer_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fix_write_i |-> buffer_busy_i[c4_buffer_i]);

  a_start_into_free_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !buffer_busy_i[next_buffer_i]);

  c_two_codewords_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && c4_valid_i && !c4_last_i);

endmodule

bind sw_rs_chien sw_rs_chien_chk u_rs_chien_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .decide_i          (decide),
    .decision_valid_i  (decision_valid_q),
    .decision_take_i   (decision_take_i),
    .decision_success_i(decision_success_q),
    .decision_count_i  (decision_count_q),
    .decision_fixes_i  (decision_fixes_q),
    .decision_t8_i     (decision_tag_q.t8),
    .start_i           (start),
    .buffer_busy_i     (buffer_busy_q),
    .next_buffer_i     (next_buffer_q),
    .c4_valid_i        (c4_valid_q),
    .c4_last_i         (c4_group_q.last),
    .c4_buffer_i       (c4_group_q.info.buffer),
    .fix_write_i       (fix_write)
);
