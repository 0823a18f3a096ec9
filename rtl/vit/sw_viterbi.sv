// Shared Viterbi decoder. Frame sync appends soft symbols to per-channel rings and posts header
// and payload work. Header jobs and 32-step payload jobs of all channels run on one
// add-compare-select engine, while a separate traceback engine releases decoded bits of the
// previous job. Payload bits leave as bytes in post order per channel, with burst markers.

module sw_viterbi
  import sw_pkg::*;
  import sw_vit_pkg::*;
#(
    parameter int unsigned NumChannels = 32
) (
    input logic clk_i,
    input logic rst_ni,

    sw_soft_if.ring      soft_ring,
    sw_post_if.sink      post,
    sw_header_if.decoder header,
    sw_byte_if.source    decoded
);

  localparam int unsigned IndexWidth = $clog2(NumChannels);
  localparam int unsigned SoftAddrWidth = IndexWidth + SoftRingAddrWidth;

  // Soft ring
  logic soft_read;
  logic [SoftAddrWidth-1:0] soft_read_address;
  soft_t soft_rdata;

  // Jobs
  logic job_valid;
  logic job_ready;
  job_t job;
  logic job_end_valid;
  job_end_t job_end;

  // Survivors and traceback
  logic survivor_write;
  logic survivor_write_header;
  logic [IndexWidth-1:0] survivor_write_channel;
  logic [SurvivorAddrWidth-1:0] survivor_write_address;
  logic [NumStates-1:0] survivor_wdata;
  logic survivor_read;
  logic survivor_read_header;
  logic [IndexWidth-1:0] survivor_read_channel;
  logic [SurvivorAddrWidth-1:0] survivor_read_address;
  logic [NumStates-1:0] survivor_rdata;
  logic traceback_valid;
  logic traceback_ready;
  traceback_t traceback;
  logic done_valid;
  logic [ChannelWidth-1:0] done_channel;
  logic done_header;
  logic done_region;
  logic [HeaderInfoBits-1:0] done_bits;
  logic release_valid;
  logic release_ready;
  release_t release_bits;

  // Output side
  logic [NumChannels-1:0] close_request;
  logic [IndexWidth-1:0] lookup_channel;
  logic lookup_slot;
  header_t lookup_header;
  status_e lookup_status;
  logic lookup_first;
  logic dequeue_valid;
  logic [IndexWidth-1:0] dequeue_channel;

  // Engine status, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumChannels-1:0] channel_busy;
  logic [NumChannels-1:0] header_busy;
  logic acs_active;
  logic [ChannelWidth-1:0] acs_channel;
  logic acs_header;
  logic traceback_active;
  logic [ChannelWidth-1:0] traceback_channel;
  logic traceback_header;
  /* verilator lint_on UNUSEDSIGNAL */

  sw_vit_scheduler #(
      .NumChannels(NumChannels)
  ) u_scheduler (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .write_valid_i        (soft_ring.valid),
      .write_channel_i      (soft_ring.channel),
      .room_o               (soft_ring.room),
      .post_valid_i         (post.valid),
      .post_kind_i          (post.kind),
      .post_channel_i       (post.channel),
      .post_slot_i          (post.slot),
      .post_symbols_i       (post.symbols),
      .post_header_i        (post.header),
      .post_status_i        (post.status),
      .header_ready_o       (header.ready),
      .header_bits_o        (header.bits),
      .header_take_i        (header.take),
      .header_take_channel_i(header.take_channel),
      .job_valid_o          (job_valid),
      .job_ready_i          (job_ready),
      .job_o                (job),
      .job_end_valid_i      (job_end_valid),
      .job_end_i            (job_end),
      .done_valid_i         (done_valid),
      .done_channel_i       (done_channel),
      .done_header_i        (done_header),
      .done_region_i        (done_region),
      .done_bits_i          (done_bits),
      .slot_free_i          (decoded.slot_free),
      .close_request_o      (close_request),
      .lookup_channel_i     (lookup_channel),
      .lookup_slot_o        (lookup_slot),
      .lookup_header_o      (lookup_header),
      .lookup_status_o      (lookup_status),
      .lookup_first_o       (lookup_first),
      .dequeue_valid_i      (dequeue_valid),
      .dequeue_channel_i    (dequeue_channel),
      .busy_o               (channel_busy),
      .header_busy_o        (header_busy)
  );

  sw_vit_soft_ring #(
      .NumChannels(NumChannels)
  ) u_soft_ring (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (soft_ring.valid),
      .write_channel_i(soft_ring.channel),
      .wdata_i        (soft_ring.data),
      .read_i         (soft_read),
      .read_channel_i (soft_read_address[SoftAddrWidth-1:SoftRingAddrWidth]),
      .read_address_i (soft_read_address[SoftRingAddrWidth-1:0]),
      .rdata_o        (soft_rdata)
  );

  sw_vit_acs #(
      .NumChannels(NumChannels)
  ) u_acs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_i             (job),
      .soft_read_o       (soft_read),
      .soft_address_o    (soft_read_address),
      .soft_data_i       (soft_rdata),
      .survivor_write_o  (survivor_write),
      .survivor_header_o (survivor_write_header),
      .survivor_channel_o(survivor_write_channel),
      .survivor_address_o(survivor_write_address),
      .survivor_data_o   (survivor_wdata),
      .traceback_valid_o (traceback_valid),
      .traceback_ready_i (traceback_ready),
      .traceback_o       (traceback),
      .job_end_valid_o   (job_end_valid),
      .job_end_o         (job_end),
      .active_o          (acs_active),
      .active_channel_o  (acs_channel),
      .active_header_o   (acs_header)
  );

  sw_vit_survivor #(
      .NumChannels(NumChannels)
  ) u_survivor (
      .clk_i          (clk_i),
      .write_i        (survivor_write),
      .write_header_i (survivor_write_header),
      .write_channel_i(survivor_write_channel),
      .write_address_i(survivor_write_address),
      .wdata_i        (survivor_wdata),
      .read_i         (survivor_read),
      .read_header_i  (survivor_read_header),
      .read_channel_i (survivor_read_channel),
      .read_address_i (survivor_read_address),
      .rdata_o        (survivor_rdata)
  );

  sw_vit_traceback #(
      .NumChannels(NumChannels)
  ) u_traceback (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .request_valid_i (traceback_valid),
      .request_ready_o (traceback_ready),
      .request_i       (traceback),
      .read_o          (survivor_read),
      .read_header_o   (survivor_read_header),
      .read_channel_o  (survivor_read_channel),
      .read_address_o  (survivor_read_address),
      .rdata_i         (survivor_rdata),
      .done_valid_o    (done_valid),
      .done_channel_o  (done_channel),
      .done_header_o   (done_header),
      .done_region_o   (done_region),
      .done_bits_o     (done_bits),
      .release_valid_o (release_valid),
      .release_ready_i (release_ready),
      .release_o       (release_bits),
      .active_o        (traceback_active),
      .active_channel_o(traceback_channel),
      .active_header_o (traceback_header)
  );

  sw_vit_output #(
      .NumChannels(NumChannels)
  ) u_output (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .release_valid_i  (release_valid),
      .release_ready_o  (release_ready),
      .release_i        (release_bits),
      .close_request_i  (close_request),
      .lookup_channel_o (lookup_channel),
      .lookup_slot_i    (lookup_slot),
      .lookup_header_i  (lookup_header),
      .lookup_status_i  (lookup_status),
      .lookup_first_i   (lookup_first),
      .dequeue_valid_o  (dequeue_valid),
      .dequeue_channel_o(dequeue_channel),
      .valid_o          (decoded.valid),
      .ready_i          (decoded.ready),
      .channel_o        (decoded.channel),
      .slot_o           (decoded.slot),
      .marker_o         (decoded.marker),
      .status_o         (decoded.status),
      .first_o          (decoded.first),
      .last_o           (decoded.last),
      .data_o           (decoded.data),
      .header_o         (decoded.header)
  );

endmodule
