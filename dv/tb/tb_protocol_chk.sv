// Stream, register bus and reset rules at the pins of the block

module tb_protocol_chk (
    tb_dut_if bus
);

  import tb_pkg::tb_log;

  default clocking cb @(posedge bus.clk);
  endclocking

  // Nothing accepted in reset
  a_reset_quiet :
  assert property (!bus.rst_n |-> !bus.s_tready && !bus.m_tvalid && !bus.irq && !bus.awready && !bus.wready &&
                   !bus.bvalid && !bus.arready && !bus.rvalid)
  else tb_log::error("a port is ready or valid in reset");

  // Sample input
  a_sample_ready :
  assert property (bus.rst_n |-> bus.s_tready)
  else tb_log::error("s_axis_tready low outside reset");
  a_sample_hold :
  assert property (disable iff (!bus.rst_n) bus.s_tvalid && !bus.s_tready |=> bus.s_tvalid && $stable(bus.s_tdata) &&
                   $stable(bus.s_tuser))
  else tb_log::error("sample changed while waiting");

  // Report output
  a_report_known :
  assert property (disable iff (!bus.rst_n) !$isunknown(bus.m_tvalid) && (!bus.m_tvalid ||
                   !$isunknown({bus.m_tdata, bus.m_tkeep, bus.m_tlast, bus.m_tuser})))
  else tb_log::error("report stream carries X");
  a_report_hold :
  assert property (disable iff (!bus.rst_n) bus.m_tvalid && !bus.m_tready |=> bus.m_tvalid && $stable(bus.m_tdata) &&
                   $stable(bus.m_tkeep) && $stable(bus.m_tlast) && $stable(bus.m_tuser))
  else tb_log::error("report beat changed or withdrawn under backpressure");
  a_keep_contiguous :
  assert property (disable iff (!bus.rst_n) bus.m_tvalid |-> bus.m_tkeep inside {8'h01, 8'h03, 8'h07, 8'h0F, 8'h1F,
                   8'h3F, 8'h7F, 8'hFF})
  else tb_log::error("tkeep not contiguous from byte 0");

  // Register bus
  a_register_known :
  assert property (disable iff (!bus.rst_n) !$isunknown({bus.awready, bus.wready, bus.bvalid, bus.arready, bus.rvalid,
                   bus.irq}))
  else tb_log::error("register bus handshake carries X");
  a_write_response_hold :
  assert property (disable iff (!bus.rst_n) bus.bvalid && !bus.bready |=> bus.bvalid && $stable(bus.bresp))
  else tb_log::error("write response withdrawn");
  a_read_data_hold :
  assert property (disable iff (!bus.rst_n) bus.rvalid && !bus.rready |=> bus.rvalid && $stable(bus.rdata) &&
                   $stable(bus.rresp))
  else tb_log::error("read data withdrawn");

  // Cover points
  c_backpressure :
  cover property (disable iff (!bus.rst_n) bus.m_tvalid && !bus.m_tready);
  c_partial_keep :
  cover property (disable iff (!bus.rst_n) bus.m_tvalid && bus.m_tready && bus.m_tlast && !bus.m_tuser &&
                  bus.m_tkeep != 8'hFF);
  c_offered_in_reset :
  cover property (!bus.rst_n && bus.s_tvalid && bus.awvalid && bus.wvalid && bus.arvalid);
  c_report_only :
  cover property (disable iff (!bus.rst_n) bus.m_tvalid && bus.m_tready && bus.m_tlast && bus.m_tuser);

endmodule
