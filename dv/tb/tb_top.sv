// Top-level testbench of sw_bdm_top

module tb_top #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8
);


  logic clk = 1'b0;
  always #5 clk = ~clk;

  tb_dut_if bus (.clk(clk));

  sw_bdm_top #(
      .NumChannels(NumChannels),
      .MaxDepth   (MaxDepth)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (bus.rst_n),
      .s_axis_tvalid_i (bus.s_tvalid),
      .s_axis_tready_o (bus.s_tready),
      .s_axis_tdata_i  (bus.s_tdata),
      .s_axis_tuser_i  (bus.s_tuser),
      .m_axis_tvalid_o (bus.m_tvalid),
      .m_axis_tready_i (bus.m_tready),
      .m_axis_tdata_o  (bus.m_tdata),
      .m_axis_tkeep_o  (bus.m_tkeep),
      .m_axis_tlast_o  (bus.m_tlast),
      .m_axis_tuser_o  (bus.m_tuser),
      .s_axil_awvalid_i(bus.awvalid),
      .s_axil_awready_o(bus.awready),
      .s_axil_awaddr_i (bus.awaddr),
      .s_axil_awprot_i (bus.awprot),
      .s_axil_wvalid_i (bus.wvalid),
      .s_axil_wready_o (bus.wready),
      .s_axil_wdata_i  (bus.wdata),
      .s_axil_wstrb_i  (bus.wstrb),
      .s_axil_bvalid_o (bus.bvalid),
      .s_axil_bready_i (bus.bready),
      .s_axil_bresp_o  (bus.bresp),
      .s_axil_arvalid_i(bus.arvalid),
      .s_axil_arready_o(bus.arready),
      .s_axil_araddr_i (bus.araddr),
      .s_axil_arprot_i (bus.arprot),
      .s_axil_rvalid_o (bus.rvalid),
      .s_axil_rready_i (bus.rready),
      .s_axil_rdata_o  (bus.rdata),
      .s_axil_rresp_o  (bus.rresp),
      .pps_i           (bus.pps),
      .irq_o           (bus.irq)
  );

  tb_protocol_chk protocol (.bus(bus));

  initial begin
    string name;
    tb_pkg::tb_env env;
    tb_pkg::tb_tests tests;
    if (!$value$plusargs("test=%s", name)) name = "clean";
    env = new(bus, NumChannels, MaxDepth, name);
    tests = new(env);
    tests.run(name);
    $finish;
  end

endmodule
