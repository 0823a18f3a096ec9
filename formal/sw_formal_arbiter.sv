// Formal harness for both round-robin arbiters, properties come from the bound checker

module sw_formal_arbiter #(
    parameter int unsigned Width = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] ingest_request_i,
    input logic             ingest_advance_i,
    input logic [Width-1:0] vit_request_i,
    input logic             vit_advance_i
);

  localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1;
  localparam int unsigned PassWidth = $clog2(Width + 1);

  logic started = 1'b0;
  logic ingest_valid;
  logic [IndexWidth-1:0] ingest_index;
  logic vit_valid;
  logic [IndexWidth-1:0] vit_index;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  sw_ingest_arbiter #(
      .Width(Width)
  ) u_ingest_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(ingest_request_i),
      .advance_i(ingest_advance_i),
      .valid_o  (ingest_valid),
      .index_o  (ingest_index)
  );

  sw_vit_arbiter #(
      .Width(Width)
  ) u_vit_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (vit_request_i),
      .advance_i    (vit_advance_i),
      .grant_valid_o(vit_valid),
      .grant_index_o(vit_index)
  );

  // Reachability, the wait bound is met exactly
  c_ingest_longest_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_ingest_arbiter.u_formal_arbiter_chk.g_requester[0].passed == PassWidth'(Width - 1));
  c_vit_longest_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_vit_arbiter.u_formal_arbiter_chk.g_requester[0].passed == PassWidth'(Width - 1));

endmodule
