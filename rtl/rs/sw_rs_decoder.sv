// Shared Reed-Solomon decoder. Bytes of all channels build syndromes and fill the payload slots as
// they arrive, and a finished burst's codewords then pass Berlekamp-Massey, Chien and Forney and
// the correction write-back in a pipeline. Reports leave in the order bursts and markers arrived,
// and the formatter reads the corrected slot words afterwards.

module sw_rs_decoder
  import sw_pkg::MaxChannels;
  import sw_pkg::status_e;
  import sw_pkg::StatusOk;
  import sw_pkg::StatusRsFail;
  import sw_pkg::RsT8;
  import sw_rs_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned MaxDepth = 8
) (
    input logic                clk_i,
    input logic                rst_ni,
          sw_byte_if.sink      decoded,
          sw_report_if.decoder report
);

  localparam int unsigned ChannelBits = $clog2(NumChannels);
  localparam int unsigned DepthBits = $clog2(MaxDepth);
  localparam int unsigned RowBits = ChannelBits + DepthBits;
  localparam int unsigned SlotAddrBits = RowBits + WordIndexWidth;
  localparam int unsigned SlotDepth = 1 << SlotAddrBits;
  localparam int unsigned FixDepth = 1 << FixAddressWidth;

  // Every channel has at most two bursts between its input and its report, one of them in the slot
  localparam int unsigned OrderDepth = 2 * NumChannels + 2;
  localparam int unsigned JobDepth = NumChannels + 2;
  localparam int unsigned OrderCountWidth = $clog2(OrderDepth + 1);
  localparam int unsigned JobCountWidth = $clog2(JobDepth + 1);

  if (MaxDepth < 2 || (1 << DepthBits) != MaxDepth || MaxDepth > sw_pkg::MaxDepth) begin : g_depth_check
    $error("MaxDepth must be a power of two from 2 to %0d", sw_pkg::MaxDepth);
  end
  if (NumChannels < 2 || NumChannels > MaxChannels) begin : g_channel_check
    $error("NumChannels must lie from 2 to %0d", MaxChannels);
  end

  // Input stage
  logic fetch;
  logic [RowBits-1:0] fetch_row;
  logic [SyndromeBits-1:0] fetch_syndromes;
  logic correction_read;
  logic input_slot_write;
  logic [SlotAddrBits-1:0] input_slot_address;
  logic [WordWidth-1:0] input_slot_data;
  logic job_room;
  logic job_push;
  decode_job_t job_in;
  logic order_room;
  logic order_push;
  order_entry_t order_in;

  sw_rs_syndrome #(
      .NumChannels(NumChannels),
      .MaxDepth   (MaxDepth)
  ) u_syndrome (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .in_valid_i          (decoded.valid),
      .in_ready_o          (decoded.ready),
      .in_channel_i        (decoded.channel),
      .in_slot_i           (decoded.slot),
      .in_marker_i         (decoded.marker),
      .in_status_i         (decoded.status),
      .in_first_i          (decoded.first),
      .in_last_i           (decoded.last),
      .in_data_i           (decoded.data),
      .in_t8_i             (decoded.header.rs_code == RsT8),
      .in_kprime_i         (decoded.header.kprime),
      .in_depth_m1_i       (decoded.header.depth_m1),
      .slot_free_o         (decoded.slot_free),
      .release_valid_i     (report.release_valid),
      .release_channel_i   (report.release_channel),
      .fetch_i             (fetch),
      .fetch_row_i         (fetch_row),
      .fetch_syndromes_o   (fetch_syndromes),
      .correction_read_i   (correction_read),
      .slot_write_o        (input_slot_write),
      .slot_write_address_o(input_slot_address),
      .slot_write_data_o   (input_slot_data),
      .job_room_i          (job_room),
      .job_push_o          (job_push),
      .job_o               (job_in),
      .order_room_i        (order_room),
      .order_push_o        (order_push),
      .order_o             (order_in)
  );

  // Burst queues
  logic job_valid;
  logic job_pop;
  decode_job_t job_out;
  logic [JobCountWidth-1:0] job_count;
  logic order_valid;
  logic order_pop;
  order_entry_t order_out;
  logic [OrderCountWidth-1:0] order_count;

  sw_fifo #(
      .Width($bits(decode_job_t)),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_push),
      // Pushes are paced by the room check below
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job_out),
      .count_o    (job_count)
  );

  sw_fifo #(
      .Width($bits(order_entry_t)),
      .Depth(OrderDepth)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (order_push),
      // Pushes are paced by the room check below
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_out),
      .count_o    (order_count)
  );

  // Room for the head beat and the two beats already in the pipeline
  assign job_room   = (job_count <= JobCountWidth'(JobDepth - 3));
  assign order_room = (order_count <= OrderCountWidth'(OrderDepth - 3));

  // Syndrome fetch
  logic load_valid;
  logic load_ready;
  logic [SyndromeBits-1:0] load_syndromes;
  codeword_tag_t load_tag;

  sw_rs_fetch #(
      .NumChannels(NumChannels),
      .MaxDepth   (MaxDepth)
  ) u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (job_valid),
      .job_i            (job_out),
      .job_pop_o        (job_pop),
      .fetch_o          (fetch),
      .fetch_row_o      (fetch_row),
      .fetch_syndromes_i(fetch_syndromes),
      .load_valid_o     (load_valid),
      .load_ready_i     (load_ready),
      .load_syndromes_o (load_syndromes),
      .load_tag_o       (load_tag)
  );

  // Berlekamp-Massey
  logic bm_valid;
  logic bm_take;
  logic [LocatorTerms-1:0][GfWidth-1:0] bm_locator;
  logic [EvaluatorTerms-1:0][GfWidth-1:0] bm_evaluator;
  logic [LengthWidth-1:0] bm_length;
  logic bm_length_ok;
  codeword_tag_t bm_tag;

  sw_rs_bm u_bm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .load_valid_i    (load_valid),
      .load_ready_o    (load_ready),
      .load_syndromes_i(load_syndromes),
      .load_tag_i      (load_tag),
      .out_valid_o     (bm_valid),
      .out_take_i      (bm_take),
      .out_locator_o   (bm_locator),
      .out_evaluator_o (bm_evaluator),
      .out_length_o    (bm_length),
      .out_length_ok_o (bm_length_ok),
      .out_tag_o       (bm_tag)
  );

  // Chien search and Forney
  logic [1:0] buffer_release;
  logic fix_write;
  logic [FixAddressWidth-1:0] fix_write_address;
  logic [FixWidth-1:0] fix_write_data;
  logic decision_valid;
  logic decision_take;
  logic decision_buffer;
  logic [FixIndexWidth-1:0] decision_fixes;
  logic decision_success;
  logic [LengthWidth-1:0] decision_count;
  codeword_tag_t decision_tag;

  sw_rs_chien u_chien (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_valid_i         (bm_valid),
      .in_take_o          (bm_take),
      .in_locator_i       (bm_locator),
      .in_evaluator_i     (bm_evaluator),
      .in_length_i        (bm_length),
      .in_length_ok_i     (bm_length_ok),
      .in_tag_i           (bm_tag),
      .buffer_release_i   (buffer_release),
      .fix_write_o        (fix_write),
      .fix_write_address_o(fix_write_address),
      .fix_write_data_o   (fix_write_data),
      .decision_valid_o   (decision_valid),
      .decision_take_i    (decision_take),
      .decision_buffer_o  (decision_buffer),
      .decision_fixes_o   (decision_fixes),
      .decision_success_o (decision_success),
      .decision_count_o   (decision_count),
      .decision_tag_o     (decision_tag)
  );

  logic fix_read;
  logic [FixAddressWidth-1:0] fix_read_address;
  logic [FixWidth-1:0] fix_read_data;

  // Below the macro size, but in flops the write decode and read mux take far more area
  sw_ram_1r1w #(
      .Depth      (FixDepth),
      .Width      (FixWidth),
      .AlwaysMacro(1'b1)
  ) u_fix_ram (
      .clk_i          (clk_i),
      .read_i         (fix_read),
      .read_address_i (fix_read_address),
      .rdata_o        (fix_read_data),
      .write_i        (fix_write),
      .write_address_i(fix_write_address),
      .wdata_i        (fix_write_data)
  );

  // Correction write-back
  logic [SlotAddrBits-1:0] correction_read_address;
  logic correction_write;
  logic [SlotAddrBits-1:0] correction_write_address;
  logic [WordWidth-1:0] correction_write_data;
  logic [WordWidth-1:0] slot_rdata;
  logic result_valid;
  logic result_take;
  // Channel fields are sized for the largest build
  /* verilator lint_off UNUSEDSIGNAL */
  burst_result_t result;
  /* verilator lint_on UNUSEDSIGNAL */

  sw_rs_writeback #(
      .NumChannels(NumChannels),
      .MaxDepth   (MaxDepth)
  ) u_writeback (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .decision_valid_i    (decision_valid),
      .decision_take_o     (decision_take),
      .decision_buffer_i   (decision_buffer),
      .decision_fixes_i    (decision_fixes),
      .decision_success_i  (decision_success),
      .decision_count_i    (decision_count),
      .decision_tag_i      (decision_tag),
      .fix_read_o          (fix_read),
      .fix_read_address_o  (fix_read_address),
      .fix_read_data_i     (fix_read_data),
      .slot_read_o         (correction_read),
      .slot_read_address_o (correction_read_address),
      .slot_read_data_i    (slot_rdata),
      .slot_write_o        (correction_write),
      .slot_write_address_o(correction_write_address),
      .slot_write_data_o   (correction_write_data),
      .buffer_release_o    (buffer_release),
      .result_valid_o      (result_valid),
      .result_take_i       (result_take),
      .result_o            (result)
  );

  // Payload slots. Corrections read ahead of the formatter, and input and correction writes
  // never meet because the input stage holds a word-ending byte while a correction reads.
  logic format_read;
  logic [SlotAddrBits-1:0] format_address;
  logic slot_read;
  logic [SlotAddrBits-1:0] slot_read_address;
  logic slot_write;
  logic [SlotAddrBits-1:0] slot_write_address;
  logic [WordWidth-1:0] slot_write_data;

  assign report.read_ready = !correction_read && rst_ni;
  assign format_read = report.read_valid && report.read_ready;
  assign format_address = {
    report.read_channel,
    report.read_address[WordIndexWidth+:DepthBits],
    report.read_address[WordIndexWidth-1:0]
  };
  assign slot_read = correction_read || format_read;
  assign slot_read_address = correction_read ? correction_read_address : format_address;
  assign slot_write = input_slot_write || correction_write;
  assign slot_write_address = input_slot_write ? input_slot_address : correction_write_address;
  assign slot_write_data = input_slot_write ? input_slot_data : correction_write_data;

  sw_ram_1r1w #(
      .Depth(SlotDepth),
      .Width(WordWidth)
  ) u_slot_ram (
      .clk_i          (clk_i),
      .read_i         (slot_read),
      .read_address_i (slot_read_address),
      .rdata_o        (slot_rdata),
      .write_i        (slot_write),
      .write_address_i(slot_write_address),
      .wdata_i        (slot_write_data)
  );

  // Formatter read data, two cycles after the request
  logic format_pending_q;
  logic data_valid_q;
  logic [WordWidth-1:0] data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      format_pending_q <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      format_pending_q <= format_read;
      data_valid_q <= format_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (format_pending_q) begin
      data_q <= slot_rdata;
    end
  end

  assign report.data_valid = data_valid_q;
  assign report.data = data_q;

  // Reports in arrival order
  logic report_valid_q;
  logic [ChannelBits-1:0] report_channel_q;
  logic report_slot_q;
  status_e report_status_q;
  logic [sw_pkg::MaxDepth-1:0][7:0] report_corrected_q;
  logic report_load;

  assign report_load = (!report_valid_q || report.ready) && order_valid &&
      (order_out.marker || result_valid);
  assign order_pop = report_load;
  assign result_take = report_load && !order_out.marker;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
    end else if (report_load) begin
      report_valid_q <= 1'b1;
    end else if (report.ready) begin
      report_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (report_load) begin
      report_channel_q <= order_out.channel[ChannelBits-1:0];
      if (order_out.marker) begin
        report_slot_q <= order_out.slot;
        report_status_q <= order_out.status;
        report_corrected_q <= '0;
      end else begin
        report_slot_q <= result.slot;
        report_status_q <= result.failed ? StatusRsFail : StatusOk;
        report_corrected_q <= result.corrected;
      end
    end
  end

  assign report.valid = report_valid_q && rst_ni;
  assign report.channel = report_channel_q;
  assign report.slot = report_slot_q;
  assign report.status = report_status_q;
  assign report.corrected = report_corrected_q;

endmodule
