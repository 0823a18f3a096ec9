// Assertions on the Berlekamp-Massey slot sequencing

module sw_rs_bm_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       finishing_i,
    input logic       phase_i,
    input logic [1:0] out_valid_i,
    input logic       load_i,
    input logic [1:0] busy_i
);

  // A result never overwrites one that the Chien search has not taken
  a_result_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finishing_i |-> !out_valid_i[phase_i]);

  a_load_idle_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !busy_i[!phase_i]);

  c_both_slots_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) busy_i == 2'b11);

endmodule

bind sw_rs_bm sw_rs_bm_chk u_rs_bm_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .finishing_i(finishing),
    .phase_i    (phase_q),
    .out_valid_i(out_valid_q),
    .load_i     (load),
    .busy_i     (busy_q)
);
