// One cell of the reformulated inversionless Berlekamp-Massey array

module sw_rs_bm_cell
  import sw_rs_pkg::*;
(
    input  logic clk_i,
    input  logic load_i,
    input  gf_t  init_i,
    input  gf_t  gamma_i,
    input  gf_t  discrepancy_i,
    input  logic swap_i,
    input  gf_t  upper_i,
    output gf_t  delta_o
);

  gf_product_t scaled_q;
  gf_product_t cancel_q;
  gf_t theta_pipe_q;
  gf_t delta_q;
  gf_t theta_q;

  // Products of one codeword are in flight while the other codeword sits in delta_q and theta_q
  always_ff @(posedge clk_i) begin
    scaled_q <= gf_clmul(gamma_i, upper_i);
    cancel_q <= gf_clmul(discrepancy_i, theta_q);
    theta_pipe_q <= swap_i ? upper_i : theta_q;

    if (load_i) begin
      delta_q <= init_i;
      theta_q <= init_i;
    end else begin
      delta_q <= gf_reduce(scaled_q ^ cancel_q);
      theta_q <= theta_pipe_q;
    end
  end

  assign delta_o = delta_q;

endmodule
