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

`ifndef SW_GLS
  // Demodulator trace of one channel (+trace_channel=N), one line per symbol record in
  // symbols.txt, for comparison with the floating-point receiver. It reads inside the RTL, so the
  // netlist simulation leaves it out.
  int trace_channel = -1;
  int trace_file;

  initial begin
    if ($value$plusargs("trace_channel=%d", trace_channel)) trace_file = $fopen("symbols.txt", "w");
  end

  always @(posedge clk) begin
    sw_ctx_pkg::symbol_t record;
    logic signed [sw_demod_pkg::InterpWidth-1:0] rails[4];
    logic signed [sw_pkg::FreqWidth-1:0] freq;
    logic signed [sw_demod_pkg::TimingIntegratorWidth-1:0] integrator;
    record = dut.demod_symbol.symbol;
    if (trace_channel >= 0 && dut.demod_symbol.valid && 32'(dut.demod_symbol.channel) == trace_channel &&
        !record.flush) begin
      rails = '{record.interp[1].i, record.interp[1].q, record.interp[3].i, record.interp[3].q};
      freq = record.ctx.carrier.freq;
      integrator = record.ctx.timing.integrator;
      $fdisplay(trace_file, "R %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", record.base_count,
                record.tau_position[sw_demod_pkg::MuWidth-1:0], record.ctx.fsync.uw_found, rails[0], rails[1], rails[2],
                rails[3], record.locked, {record.ctx.carrier.phase, record.ctx.carrier.phase_fraction}, freq,
                record.ctx.timing.mu, integrator, record.step.advance, record.ctx.carrier.loaded,
                record.ctx.carrier.moment_count);
    end
  end
`endif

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
