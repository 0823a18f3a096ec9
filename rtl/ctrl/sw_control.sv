// Control and output unit: register map, channel configuration and windows, PPS latch,
// counters, interrupt, burst descriptors and the report stream. The register blocks share one
// register bus from the AXI4-Lite slave, and each returns its own registered read word, which
// the slave combines.

module sw_control #(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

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
    output logic irq_o,

    // Units
    sw_cfg_if.regs         cfg,
    sw_report_if.formatter report,
    sw_descriptor_if.store descriptor,
    sw_event_if.sink       ingest_event,
    sw_event_if.sink       acq_event,
    sw_event_if.sink       fsync_event
);

  import sw_pkg::*;
  import sw_ctrl_pkg::DataWidth;
  import sw_ctrl_pkg::RegIndexWidth;
  import sw_ctrl_pkg::NumIrq;
  import sw_ctrl_pkg::IrqReport;
  import sw_ctrl_pkg::IrqWindow;
  import sw_ctrl_pkg::IrqDrop;
  import sw_ctrl_pkg::IrqPps;

  localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1;

  // The formatter drains a report faster than the RS decoder finishes one with payload, so a few
  // entries are enough, and a full queue only holds the decoder back.
  localparam int unsigned ReportQueueDepth = 8;

  // Protection bits and write strobes carry nothing for this block
  logic unused_axil;
  assign unused_axil = ^{s_axil_awprot_i, s_axil_arprot_i, s_axil_wstrb_i};

  // Register bus
  logic write;
  logic write_global;
  logic [ChannelIndexWidth-1:0] write_channel;
  logic [RegIndexWidth-1:0] write_index;
  logic [DataWidth-1:0] write_data;
  logic command_done;
  logic command_error;
  logic read;
  logic read_global;
  logic [ChannelIndexWidth-1:0] read_channel;
  logic [RegIndexWidth-1:0] read_index;
  logic [DataWidth-1:0] channel_read_data;
  logic [DataWidth-1:0] window_read_data;
  logic [DataWidth-1:0] pps_read_data;
  logic [DataWidth-1:0] counter_read_data;
  logic [NumIrq-1:0] irq_set;
  logic window_pop_accepted;
  logic pps_edge;
  logic drop;
  logic report_done;
  logic [ChannelIndexWidth-1:0] report_done_channel;
  logic report_done_slot;
  status_e report_done_status;

  sw_axil_regs #(
      .NumChannels(NumChannels),
      .MaxDepth   (MaxDepth)
  ) u_axil_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .write_o         (write),
      .write_global_o  (write_global),
      .write_channel_o (write_channel),
      .write_index_o   (write_index),
      .write_data_o    (write_data),
      .command_done_i  (command_done),
      .command_error_i (command_error),
      .read_o          (read),
      .read_global_o   (read_global),
      .read_channel_o  (read_channel),
      .read_index_o    (read_index),
      .read_data_i     (channel_read_data | window_read_data | pps_read_data),
      .read_late_data_i(counter_read_data),
      .irq_set_i       (irq_set),
      .irq_o           (irq_o)
  );

  always_comb begin
    irq_set = '0;
    irq_set[IrqReport] = report_done;
    irq_set[IrqWindow] = window_pop_accepted && cfg.window_pop_discarded;
    irq_set[IrqDrop] = drop;
    irq_set[IrqPps] = pps_edge;
  end

  // Channel configuration
  logic [NumChannels-1:0] active_window;
  logic [NumChannels-1:0] next_window;

  sw_channel_regs #(
      .NumChannels(NumChannels)
  ) u_channel_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (write),
      .write_global_i (write_global),
      .write_channel_i(write_channel),
      .write_index_i  (write_index),
      .write_data_i   (write_data),
      .read_i         (read),
      .read_global_i  (read_global),
      .read_channel_i (read_channel),
      .read_index_i   (read_index),
      .read_data_o    (channel_read_data),
      .enable_o       (cfg.enable),
      .sym_rate_o     (cfg.sym_rate),
      .uw_select_o    (cfg.uw_select),
      .acq_range_o    (cfg.acq_range),
      .threshold_o    (cfg.threshold),
      .mode_i         (cfg.mode),
      .active_window_i(active_window),
      .next_window_i  (next_window)
  );

  // Windows
  logic window_view_valid;
  logic window_view_free_run;
  logic [CountWidth-1:0] window_view_open_at;
  logic [CountWidth-1:0] window_view_close_at;

  sw_window_regs #(
      .NumChannels(NumChannels)
  ) u_window_regs (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .write_i               (write),
      .write_global_i        (write_global),
      .write_channel_i       (write_channel),
      .write_index_i         (write_index),
      .write_data_i          (write_data),
      .command_done_o        (command_done),
      .command_error_o       (command_error),
      .read_i                (read),
      .read_global_i         (read_global),
      .read_channel_i        (read_channel),
      .read_index_i          (read_index),
      .read_data_o           (window_read_data),
      .window_valid_o        (cfg.window_valid),
      .window_new_o          (cfg.window_new),
      .window_cancel_o       (cfg.window_cancel),
      .window_read_channel_i (cfg.window_read_channel),
      .window_view_valid_o   (window_view_valid),
      .window_view_free_run_o(window_view_free_run),
      .window_view_open_at_o (window_view_open_at),
      .window_view_close_at_o(window_view_close_at),
      .window_view_tag_o     (cfg.window_view_tag),
      .window_pop_i          (cfg.window_pop),
      .window_pop_channel_i  (cfg.window_pop_channel),
      .window_pop_tag_i      (cfg.window_pop_tag),
      .window_pop_accepted_o (window_pop_accepted),
      .active_window_o       (active_window),
      .next_window_o         (next_window)
  );

  assign cfg.window_view = {
    window_view_valid, window_view_free_run, window_view_open_at, window_view_close_at
  };

  // PPS latch
  sw_pps #(
      .NumChannels(NumChannels)
  ) u_pps (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pps_i         (pps_i),
      .sample_count_i(cfg.sample_count),
      .read_i        (read),
      .read_global_i (read_global),
      .read_channel_i(read_channel),
      .read_index_i  (read_index),
      .read_data_o   (pps_read_data),
      .edge_o        (pps_edge)
  );

  // Counters
  sw_counters #(
      .NumChannels(NumChannels)
  ) u_counters (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ingest_valid_i   (ingest_event.valid),
      .ingest_channel_i (ingest_event.channel),
      .ingest_kind_i    (ingest_event.kind),
      .acq_valid_i      (acq_event.valid),
      .acq_channel_i    (acq_event.channel),
      .acq_kind_i       (acq_event.kind),
      .fsync_valid_i    (fsync_event.valid),
      .fsync_channel_i  (fsync_event.channel),
      .fsync_kind_i     (fsync_event.kind),
      .discard_valid_i  (window_pop_accepted && cfg.window_pop_discarded),
      .discard_channel_i(cfg.window_pop_channel),
      .stray_i          (cfg.stray_sample),
      .report_valid_i   (report_done),
      .report_channel_i (report_done_channel),
      .report_status_i  (report_done_status),
      .read_i           (read),
      .read_global_i    (read_global),
      .read_channel_i   (read_channel),
      .read_index_i     (read_index),
      .read_data_o      (counter_read_data),
      .drop_o           (drop)
  );

  // Descriptors
  logic descriptor_read;
  logic [ChannelIndexWidth-1:0] descriptor_read_channel;
  logic descriptor_read_slot;
  descriptor_t descriptor_read_data;

  sw_descriptor_store #(
      .NumChannels(NumChannels)
  ) u_descriptor_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .free_o            (descriptor.free),
      .next_slot_o       (descriptor.next_slot),
      .allocate_i        (descriptor.allocate),
      .allocate_channel_i(descriptor.allocate_channel),
      .write_i           (descriptor.write),
      .write_channel_i   (descriptor.write_channel),
      .write_slot_i      (descriptor.write_slot),
      .write_data_i      (descriptor.write_data),
      .read_i            (descriptor_read),
      .read_channel_i    (descriptor_read_channel),
      .read_slot_i       (descriptor_read_slot),
      .read_data_o       (descriptor_read_data),
      .release_i         (report_done),
      .release_channel_i (report_done_channel),
      .release_slot_i    (report_done_slot)
  );

  // Report queue and formatter
  logic queue_valid;
  logic queue_ready;
  logic [ChannelIndexWidth-1:0] queue_channel;
  logic queue_slot;
  status_e queue_status;
  logic [sw_pkg::MaxDepth-1:0][7:0] queue_corrected;

  sw_report_queue #(
      .NumChannels(NumChannels),
      .Depth      (ReportQueueDepth)
  ) u_report_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (report.valid),
      .in_ready_o     (report.ready),
      .in_channel_i   (report.channel),
      .in_slot_i      (report.slot),
      .in_status_i    (report.status),
      .in_corrected_i (report.corrected),
      .out_valid_o    (queue_valid),
      .out_ready_i    (queue_ready),
      .out_channel_o  (queue_channel),
      .out_slot_o     (queue_slot),
      .out_status_o   (queue_status),
      .out_corrected_o(queue_corrected)
  );

  sw_report_formatter #(
      .NumChannels(NumChannels)
  ) u_report_formatter (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .queue_valid_i       (queue_valid),
      .queue_ready_o       (queue_ready),
      .queue_channel_i     (queue_channel),
      .queue_slot_i        (queue_slot),
      .queue_status_i      (queue_status),
      .queue_corrected_i   (queue_corrected),
      .descriptor_read_o   (descriptor_read),
      .descriptor_channel_o(descriptor_read_channel),
      .descriptor_slot_o   (descriptor_read_slot),
      .descriptor_i        (descriptor_read_data),
      .read_valid_o        (report.read_valid),
      .read_ready_i        (report.read_ready),
      .read_channel_o      (report.read_channel),
      .read_address_o      (report.read_address),
      .data_valid_i        (report.data_valid),
      .data_i              (report.data),
      .release_valid_o     (report.release_valid),
      .release_channel_o   (report.release_channel),
      .m_axis_tvalid_o     (m_axis_tvalid_o),
      .m_axis_tready_i     (m_axis_tready_i),
      .m_axis_tdata_o      (m_axis_tdata_o),
      .m_axis_tkeep_o      (m_axis_tkeep_o),
      .m_axis_tlast_o      (m_axis_tlast_o),
      .m_axis_tuser_o      (m_axis_tuser_o),
      .done_valid_o        (report_done),
      .done_channel_o      (report_done_channel),
      .done_slot_o         (report_done_slot),
      .done_status_o       (report_done_status)
  );

endmodule
