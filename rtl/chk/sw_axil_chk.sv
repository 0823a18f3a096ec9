// AXI4-Lite slave handshake rules of the register port

module sw_axil_chk #(
    parameter int unsigned AddrWidth = 16,
    parameter int unsigned DataWidth = 32
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 awvalid,
    input logic                 awready,
    input logic [AddrWidth-1:0] awaddr,
    input logic                 wvalid,
    input logic                 wready,
    input logic [DataWidth-1:0] wdata,
    input logic                 bvalid,
    input logic                 bready,
    input logic [          1:0] bresp,
    input logic                 arvalid,
    input logic                 arready,
    input logic [AddrWidth-1:0] araddr,
    input logic                 rvalid,
    input logic                 rready,
    input logic [DataWidth-1:0] rdata,
    input logic [          1:0] rresp
);

  // Nothing is accepted or offered in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !awready && !wready && !bvalid && !arready && !rvalid);

  // Ready in the first cycle after reset
  a_ready_after_reset :
  assert property (@(posedge clk_i) rst_ni && $rose(rst_ni) |-> awready && wready && arready);

  // Responses held until taken
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));

  // Master side
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> wvalid && $stable(
      wdata
  ));
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arvalid && !arready |=> arvalid && $stable(
      araddr
  ));

  // Every response answers exactly one request
  int unsigned writes_open;
  int unsigned data_open;
  int unsigned reads_open;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      writes_open <= 0;
      data_open   <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + 32'(awvalid && awready) - 32'(bvalid && bready);
      data_open   <= data_open + 32'(wvalid && wready) - 32'(bvalid && bready);
      reads_open  <= reads_open + 32'(arvalid && arready) - 32'(rvalid && rready);
    end
  end

  a_b_answers_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bvalid |-> writes_open != 0 && data_open != 0);
  a_r_answers_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid |-> reads_open != 0);
  a_bresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid |-> bresp inside {2'b00, 2'b10});
  a_rresp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid |-> rresp inside {2'b00, 2'b10});

endmodule

bind sw_axil_regs sw_axil_chk #(
    .AddrWidth(sw_ctrl_pkg::AddrWidth),
    .DataWidth(sw_ctrl_pkg::DataWidth)
) u_axil_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .awvalid(s_axil_awvalid_i),
    .awready(s_axil_awready_o),
    .awaddr (s_axil_awaddr_i),
    .wvalid (s_axil_wvalid_i),
    .wready (s_axil_wready_o),
    .wdata  (s_axil_wdata_i),
    .bvalid (s_axil_bvalid_o),
    .bready (s_axil_bready_i),
    .bresp  (s_axil_bresp_o),
    .arvalid(s_axil_arvalid_i),
    .arready(s_axil_arready_o),
    .araddr (s_axil_araddr_i),
    .rvalid (s_axil_rvalid_o),
    .rready (s_axil_rready_i),
    .rdata  (s_axil_rdata_o),
    .rresp  (s_axil_rresp_o)
);
