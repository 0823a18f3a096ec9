// Formal harness for the Viterbi scheduler

module sw_formal_vit_scheduler
  import sw_pkg::*;
  import sw_vit_pkg::*;
#(
    parameter  int unsigned NumChannels = 2,
    localparam int unsigned IndexWidth  = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      write_valid_i,
    input logic    [ IndexWidth-1:0] write_channel_i,
    input logic                      post_valid_i,
    input logic    [            1:0] post_kind_i,
    input logic    [ IndexWidth-1:0] post_channel_i,
    input logic                      post_slot_i,
    input logic    [           15:0] post_symbols_i,
    input header_t                   post_header_i,
    input status_e                   post_status_i,
    input logic                      header_take_i,
    input logic    [ IndexWidth-1:0] header_take_channel_i,
    input logic    [NumChannels-1:0] slot_free_i,
    input logic    [ IndexWidth-1:0] lookup_channel_i,
    input logic                      dequeue_valid_i,
    input logic    [ IndexWidth-1:0] dequeue_channel_i,

    // Engine timing and returned progress
    input logic                      engine_take_i,
    input logic                      engine_finish_i,
    input logic                      traceback_finish_i,
    input logic [  PointerWidth-1:0] end_pointer_i,
    input logic                      end_half_i,
    input logic [               2:0] end_phase_i,
    input logic [HeaderInfoBits-1:0] done_bits_i
);

  localparam logic [1:0] KindHeader = 2'd0;
  localparam logic [1:0] KindBurst = 2'd1;
  localparam logic [1:0] KindMarker = 2'd2;

  logic started = 1'b0;
  logic [NumChannels-1:0] room;
  logic [NumChannels-1:0] header_ready;
  logic [HeaderInfoBits-1:0] header_bits[NumChannels];
  logic job_valid;
  logic job_ready;
  job_t job;
  logic job_end_valid;
  job_end_t job_end;
  logic done_valid;
  logic [ChannelWidth-1:0] done_channel;
  logic done_header;
  logic done_region;
  logic [NumChannels-1:0] close_request;
  logic lookup_slot;
  header_t lookup_header;
  status_e lookup_status;
  logic lookup_first;
  logic [NumChannels-1:0] busy;
  logic [NumChannels-1:0] header_busy;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end
  end

  // The trellis engine and the traceback are each one slot that finishes after any number of
  // cycles
  logic acs_busy;
  job_t acs_job;
  logic traceback_busy;
  logic [ChannelWidth-1:0] traceback_channel;
  logic traceback_header;
  logic traceback_region;

  assign job_ready = !acs_busy && engine_take_i;
  assign job_end_valid = acs_busy && engine_finish_i && (!acs_job.traceback || !traceback_busy);
  assign done_valid = traceback_busy && traceback_finish_i;
  assign done_channel = traceback_channel;
  assign done_header = traceback_header;
  assign done_region = traceback_region;

  always_comb begin
    job_end = '0;
    job_end.channel = acs_job.channel;
    job_end.is_header = acs_job.is_header;
    job_end.traceback = acs_job.traceback;
    job_end.symbol_pointer = end_pointer_i;
    job_end.half = end_half_i;
    job_end.phase = end_phase_i;
    job_end.steps = acs_job.steps;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acs_busy <= 1'b0;
      traceback_busy <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        acs_busy <= 1'b1;
      end else if (job_end_valid) begin
        acs_busy <= 1'b0;
      end
      if (job_end_valid && acs_job.traceback) begin
        traceback_busy <= 1'b1;
      end else if (done_valid) begin
        traceback_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid && job_ready) begin
      acs_job <= job;
    end
    if (job_end_valid && acs_job.traceback) begin
      traceback_channel <= acs_job.channel;
      traceback_header  <= acs_job.is_header;
      traceback_region  <= acs_job.region;
    end
  end

  // Frame sync, the output stage and the header reader keep the rules that the bound checkers
  // assert in simulation
  logic [1:0] entries[NumChannels];
  logic [NumChannels-1:0] header_open;

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (!rst_ni) begin
        entries[ch] <= '0;
      end else begin
        entries[ch] <= entries[ch] +
            2'(post_valid_i && (post_kind_i == KindBurst || post_kind_i == KindMarker) &&
            post_channel_i == IndexWidth'(ch)) -
            2'(dequeue_valid_i && dequeue_channel_i == IndexWidth'(ch));
      end
    end
  end

  // The header traceback is not part of header_busy, but frame sync waits for the result
  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      if (!rst_ni) begin
        header_open[ch] <= 1'b0;
      end else if (job_valid && job_ready && job.is_header && job.channel == ChannelWidth'(ch)) begin
        header_open[ch] <= 1'b1;
      end else if (done_valid && done_header && done_channel == ChannelWidth'(ch)) begin
        header_open[ch] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (write_valid_i) begin
        assume (room[write_channel_i]);
      end
      if (post_valid_i && post_kind_i == KindHeader) begin
        assume (!header_busy[post_channel_i] && !header_open[post_channel_i]);
      end
      if (post_valid_i && (post_kind_i == KindBurst || post_kind_i == KindMarker)) begin
        assume (entries[post_channel_i] != 2'd2);
      end
      if (header_take_i) begin
        assume (header_ready[header_take_channel_i]);
      end
      if (dequeue_valid_i) begin
        assume (entries[dequeue_channel_i] != '0 && !busy[dequeue_channel_i]);
      end
    end
  end

  sw_vit_scheduler #(
      .NumChannels(NumChannels)
  ) u_scheduler (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .write_valid_i        (write_valid_i),
      .write_channel_i      (write_channel_i),
      .room_o               (room),
      .post_valid_i         (post_valid_i),
      .post_kind_i          (post_kind_i),
      .post_channel_i       (post_channel_i),
      .post_slot_i          (post_slot_i),
      .post_symbols_i       (post_symbols_i),
      .post_header_i        (post_header_i),
      .post_status_i        (post_status_i),
      .header_ready_o       (header_ready),
      .header_bits_o        (header_bits),
      .header_take_i        (header_take_i),
      .header_take_channel_i(header_take_channel_i),
      .job_valid_o          (job_valid),
      .job_ready_i          (job_ready),
      .job_o                (job),
      .job_end_valid_i      (job_end_valid),
      .job_end_i            (job_end),
      .done_valid_i         (done_valid),
      .done_channel_i       (done_channel),
      .done_header_i        (done_header),
      .done_region_i        (done_region),
      .done_bits_i          (done_bits_i),
      .slot_free_i          (slot_free_i),
      .close_request_o      (close_request),
      .lookup_channel_i     (lookup_channel_i),
      .lookup_slot_o        (lookup_slot),
      .lookup_header_o      (lookup_header),
      .lookup_status_o      (lookup_status),
      .lookup_first_o       (lookup_first),
      .dequeue_valid_i      (dequeue_valid_i),
      .dequeue_channel_i    (dequeue_channel_i),
      .busy_o               (busy),
      .header_busy_o        (header_busy)
  );

  // Reachability, a later job of a burst and a header job on each region
  c_restored_job :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid && job_ready && !job.is_header && job.restore);
  c_both_regions :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid && job_ready && job.is_header && job.region && traceback_busy && traceback_header);

endmodule
