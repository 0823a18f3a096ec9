// Round-robin grants: only to a requester, and within Width grants of a held request

module sw_formal_arbiter_chk #(
    parameter int unsigned Width = 4,
    parameter int unsigned IndexWidth = 2
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [     Width-1:0] request,
    input logic                  advance,
    input logic                  grant_valid,
    input logic [IndexWidth-1:0] grant_index
);

  localparam int unsigned PassWidth = $clog2(Width + 1);

  logic grant;

  assign grant = advance && grant_valid;

  a_valid_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid == (|request));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !grant_valid || (32'(grant_index) < Width && request[grant_index]));

  // Grants that went to others while this request was held
  for (genvar index = 0; index < Width; index++) begin : g_requester
    logic [PassWidth-1:0] passed;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !request[index]) begin
        passed <= '0;
      end else if (grant) begin
        passed <= (grant_index == IndexWidth'(index)) ? '0 : passed + 1'b1;
      end
    end

    a_wait_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) passed < PassWidth'(Width));
  end

endmodule

bind sw_ingest_arbiter sw_formal_arbiter_chk #(
    .Width     (Width),
    .IndexWidth(IndexWidth)
) u_formal_arbiter_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .request    (request_i),
    .advance    (advance_i),
    .grant_valid(valid_o),
    .grant_index(index_o)
);

bind sw_vit_arbiter sw_formal_arbiter_chk #(
    .Width     (Width),
    .IndexWidth(IndexWidth)
) u_formal_arbiter_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .request    (request_i),
    .advance    (advance_i),
    .grant_valid(grant_valid_o),
    .grant_index(grant_index_o)
);
