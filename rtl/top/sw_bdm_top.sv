// Spreadwing-BDM multichannel OQPSK burst demodulator and decoder. Samples of all channels
// share one stream into per-channel rings. Acquisition, the demodulator pipeline and both
// decoders are built once and keep each channel's state in context memories, so the channel
// count only sizes the memories.

module sw_bdm_top #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Sample input
    input  logic                            s_axis_tvalid_i,
    output logic                            s_axis_tready_o,
    input  logic [                    31:0] s_axis_tdata_i,
    input  logic [sw_pkg::ChannelWidth-1:0] s_axis_tuser_i,

    // Report output
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [63:0] m_axis_tdata_o,
    output logic [ 7:0] m_axis_tkeep_o,
    output logic        m_axis_tlast_o,
    output logic        m_axis_tuser_o,

    // Register access
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [15:0] s_axil_awaddr_i,
    input  logic [ 2:0] s_axil_awprot_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    output logic [ 1:0] s_axil_bresp_o,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    input  logic [15:0] s_axil_araddr_i,
    input  logic [ 2:0] s_axil_arprot_i,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,

    // Time reference and interrupt
    input  logic pps_i,
    output logic irq_o
);

  sw_cfg_if #(.NumChannels(NumChannels)) cfg ();
  sw_acq_if #(.NumChannels(NumChannels)) acq ();
  sw_issue_if #(.NumChannels(NumChannels)) issue ();
  sw_symbol_if #(.NumChannels(NumChannels)) demod_symbol ();
  sw_writeback_if #(.NumChannels(NumChannels)) writeback ();
  sw_soft_if #(.NumChannels(NumChannels)) soft_ring ();
  sw_post_if #(.NumChannels(NumChannels)) post ();
  sw_header_if #(.NumChannels(NumChannels)) header ();
  sw_descriptor_if #(.NumChannels(NumChannels)) descriptor ();
  sw_byte_if #(.NumChannels(NumChannels)) decoded ();
  sw_report_if #(.NumChannels(NumChannels)) report ();
  sw_event_if #(.NumChannels(NumChannels)) ingest_event ();
  sw_event_if #(.NumChannels(NumChannels)) acq_event ();
  sw_event_if #(.NumChannels(NumChannels)) fsync_event ();

  // Ingest and context store
  sw_ingest #(
      .NumChannels(NumChannels)
  ) u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .cfg            (cfg.ingest),
      .acq            (acq.ingest),
      .issue          (issue.source),
      .writeback      (writeback.sink),
      .soft_ring      (soft_ring.monitor),
      .header         (header.monitor),
      .descriptor     (descriptor.monitor),
      .events         (ingest_event.source)
  );

  // Acquisition
  sw_acq #(
      .NumChannels(NumChannels)
  ) u_acq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg   (cfg.acq),
      .acq   (acq.acq),
      .events(acq_event.source)
  );

  // Timing and carrier recovery
  sw_demod #(
      .NumChannels(NumChannels)
  ) u_demod (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .issue (issue.sink),
      .symbol(demod_symbol.source)
  );

  // Frame sync
  sw_frame_sync #(
      .NumChannels(NumChannels),
      .MaxDepth   (MaxDepth)
  ) u_frame_sync (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .symbol    (demod_symbol.sink),
      .writeback (writeback.source),
      .soft_ring (soft_ring.writer),
      .post      (post.source),
      .header    (header.user),
      .descriptor(descriptor.user),
      .events    (fsync_event.source)
  );

  // Viterbi decoder
  sw_viterbi #(
      .NumChannels(NumChannels)
  ) u_viterbi (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .soft_ring(soft_ring.ring),
      .post   (post.sink),
      .header (header.decoder),
      .decoded(decoded.source)
  );

  // Reed-Solomon decoder
  sw_rs_decoder #(
      .NumChannels(NumChannels),
      .MaxDepth   (MaxDepth)
  ) u_rs_decoder (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .decoded(decoded.sink),
      .report (report.decoder)
  );

  // Control and output
  sw_control #(
      .NumChannels(NumChannels),
      .MaxDepth   (MaxDepth)
  ) u_control (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .m_axis_tvalid_o (m_axis_tvalid_o),
      .m_axis_tready_i (m_axis_tready_i),
      .m_axis_tdata_o  (m_axis_tdata_o),
      .m_axis_tkeep_o  (m_axis_tkeep_o),
      .m_axis_tlast_o  (m_axis_tlast_o),
      .m_axis_tuser_o  (m_axis_tuser_o),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .pps_i           (pps_i),
      .irq_o           (irq_o),
      .cfg             (cfg.regs),
      .report          (report.formatter),
      .descriptor      (descriptor.store),
      .ingest_event    (ingest_event.sink),
      .acq_event       (acq_event.sink),
      .fsync_event     (fsync_event.sink)
  );

endmodule
