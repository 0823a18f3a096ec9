// Per-channel bookkeeping and job choice for the shared Viterbi engine. Each channel keeps
// its soft-ring write pointer, a two-entry queue of posted bursts with the decode progress of
// the head burst, and one header job. Jobs are chosen round-robin, header jobs first, and pass
// through registered stages that fetch the channel's context and work out the job shape.

module sw_vit_scheduler
  import sw_pkg::*;
  import sw_vit_pkg::*;
#(
    parameter  int unsigned NumChannels = 32,
    localparam int unsigned IndexWidth  = $clog2(NumChannels)
) (
    input logic clk_i,
    input logic rst_ni,

    // Soft ring writes
    input  logic                   write_valid_i,
    input  logic [ IndexWidth-1:0] write_channel_i,
    output logic [NumChannels-1:0] room_o,

    // Posts
    input logic                     post_valid_i,
    input logic    [           1:0] post_kind_i,
    input logic    [IndexWidth-1:0] post_channel_i,
    input logic                     post_slot_i,
    input logic    [          15:0] post_symbols_i,
    input header_t                  post_header_i,
    input status_e                  post_status_i,

    // Header results
    output logic [NumChannels-1:0] header_ready_o,
    output logic [HeaderInfoBits-1:0] header_bits_o[NumChannels],
    input logic header_take_i,
    input logic [IndexWidth-1:0] header_take_channel_i,

    // Jobs to the engine
    output logic job_valid_o,
    input  logic job_ready_i,
    output job_t job_o,

    // Engine and traceback completion
    input logic job_end_valid_i,
    input job_end_t job_end_i,
    input logic done_valid_i,
    input logic [ChannelWidth-1:0] done_channel_i,
    input logic done_header_i,
    input logic done_region_i,
    input logic [HeaderInfoBits-1:0] done_bits_i,

    // Output side
    input  logic    [NumChannels-1:0] slot_free_i,
    output logic    [NumChannels-1:0] close_request_o,
    input  logic    [ IndexWidth-1:0] lookup_channel_i,
    output logic                      lookup_slot_o,
    output header_t                   lookup_header_o,
    output status_e                   lookup_status_o,
    output logic                      lookup_first_o,
    input  logic                      dequeue_valid_i,
    input  logic    [ IndexWidth-1:0] dequeue_channel_i,

    // Status for the checker
    output logic [NumChannels-1:0] busy_o,
    output logic [NumChannels-1:0] header_busy_o
);

  localparam logic [1:0] KindHeader = 2'd0;
  localparam logic [1:0] KindBurst = 2'd1;
  localparam logic [1:0] KindMarker = 2'd2;
  localparam logic [1:0] KindAbort = 2'd3;
  localparam int unsigned ProductWidth = 11;

  typedef struct packed {
    logic valid;
    logic marker;
    logic aborted;
    logic complete;
    logic slot;
    header_t header;
    status_e status;
    logic [PointerWidth-1:0] start;
  } entry_t;

  typedef struct packed {
    logic started;
    logic drained;
    logic [PointerWidth-1:0] symbol_pointer;
    logic half;
    logic [2:0] phase;
    logic [StepCountWidth-1:0] steps_done;
    logic [StepCountWidth-1:0] steps_total;
  } progress_t;

  typedef struct packed {
    logic [IndexWidth-1:0] channel;
    logic is_header;
    logic region;
    logic [PointerWidth-1:0] header_start;
    rate_e rate;
    progress_t progress;
  } fetch_t;

  // Per-channel state seen by the shared logic
  entry_t head[NumChannels];
  progress_t progress[NumChannels];
  logic [PointerWidth-1:0] header_start[NumChannels];
  logic [NumChannels-1:0] payload_request;
  logic [NumChannels-1:0] header_request;

  // Shared pick state
  logic [1:0] region_busy;
  logic region_free;
  logic pick_allowed;
  logic header_grant_valid;
  logic [IndexWidth-1:0] header_grant;
  logic payload_grant_valid;
  logic [IndexWidth-1:0] payload_grant;
  logic pick_header;
  logic pick_payload;
  logic [IndexWidth-1:0] pick_channel;
  logic pick_region;
  logic grant_valid_q;
  logic grant_header_q;
  logic grant_region_q;
  logic grant_started_q;
  logic [IndexWidth-1:0] grant_channel_q;
  logic fetch_valid_q;
  fetch_t fetch_q;
  logic [ProductWidth-1:0] fetch_partial_q[4];
  logic total_write;
  logic [IndexWidth-1:0] total_channel;
  logic [StepCountWidth-1:0] total_value;
  job_t job_q;
  logic job_valid_q;

  // Channel state
  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    entry_t queue_q[2];
    entry_t queue_d[2];
    progress_t progress_q;
    progress_t progress_d;
    logic [PointerWidth-1:0] write_pointer_q;
    logic [PointerWidth-1:0] write_pointer_d;
    logic writing_q;
    logic writing_d;
    logic [15:0] unwritten_q;
    logic [15:0] unwritten_d;
    logic busy_q;
    logic busy_d;
    logic header_queued_q;
    logic header_queued_d;
    logic header_reading_q;
    logic header_reading_d;
    logic header_tracing_q;
    logic header_tracing_d;
    logic [PointerWidth-1:0] header_start_q;
    logic [PointerWidth-1:0] header_start_d;
    logic header_ready_q;
    logic header_ready_d;
    logic [HeaderInfoBits-1:0] header_bits_q;

    logic write_hit;
    logic post_hit;
    logic pick_hit;
    logic end_hit;
    logic done_hit;
    logic dequeue_hit;
    logic take_hit;
    logic [PointerWidth-1:0] oldest;
    logic [PointerWidth-1:0] used;
    logic [PointerWidth-1:0] available;

    assign write_hit = write_valid_i && (write_channel_i == IndexWidth'(channel));
    assign post_hit = post_valid_i && (post_channel_i == IndexWidth'(channel));
    assign pick_hit = (pick_payload || pick_header) && (pick_channel == IndexWidth'(channel));
    assign end_hit = job_end_valid_i && (job_end_i.channel == ChannelWidth'(channel));
    assign done_hit = done_valid_i && (done_channel_i == ChannelWidth'(channel));
    assign dequeue_hit = dequeue_valid_i && (dequeue_channel_i == IndexWidth'(channel));
    assign take_hit = header_take_i && (header_take_channel_i == IndexWidth'(channel));

    always_comb begin
      entry_t incoming;
      logic   tail;

      queue_d = queue_q;
      progress_d = progress_q;
      write_pointer_d = write_pointer_q + PointerWidth'(write_hit);
      writing_d = writing_q;
      unwritten_d = unwritten_q;
      busy_d = busy_q;
      header_queued_d = header_queued_q;
      header_reading_d = header_reading_q;
      header_tracing_d = header_tracing_q;
      header_start_d = header_start_q;
      header_ready_d = header_ready_q;
      tail = queue_q[1].valid;

      // Payload symbols of the burst being written
      if (write_hit && writing_q) begin
        unwritten_d = unwritten_q - 1'b1;
        if (unwritten_q == 16'd1) begin
          queue_d[tail].complete = 1'b1;
          writing_d = 1'b0;
        end
      end

      if (post_hit && (post_kind_i == KindAbort) && writing_d) begin
        queue_d[tail].aborted = 1'b1;
        writing_d = 1'b0;
      end

      if (post_hit && (post_kind_i == KindHeader)) begin
        header_queued_d = 1'b1;
        header_start_d  = write_pointer_d - PointerWidth'(HeaderSymbols);
      end

      // Engine progress on the head burst
      if (pick_hit && pick_payload) begin
        busy_d = 1'b1;
        progress_d.started = 1'b1;
      end
      if (total_write && (total_channel == IndexWidth'(channel))) begin
        progress_d.steps_total = total_value;
      end
      if (end_hit && !job_end_i.is_header) begin
        progress_d.symbol_pointer = job_end_i.symbol_pointer;
        progress_d.half = job_end_i.half;
        progress_d.phase = job_end_i.phase;
        progress_d.steps_done = progress_q.steps_done + StepCountWidth'(job_end_i.steps);
        progress_d.drained = (progress_d.steps_done == progress_d.steps_total);
        if (!job_end_i.traceback) begin
          busy_d = 1'b0;
        end
      end
      if (done_hit && !done_header_i) begin
        busy_d = 1'b0;
      end

      // Header job
      if (pick_hit && pick_header) begin
        header_queued_d  = 1'b0;
        header_reading_d = 1'b1;
      end
      if (end_hit && job_end_i.is_header) begin
        header_reading_d = 1'b0;
        header_tracing_d = 1'b1;
      end
      if (take_hit) begin
        header_ready_d = 1'b0;
      end
      if (done_hit && done_header_i) begin
        header_tracing_d = 1'b0;
        header_ready_d   = 1'b1;
      end

      // Retire the head, then append a new burst
      if (dequeue_hit) begin
        queue_d[0] = queue_d[1];
        queue_d[1].valid = 1'b0;
        progress_d = '0;
        progress_d.symbol_pointer = queue_d[0].start;
      end

      incoming = '0;
      incoming.valid = 1'b1;
      incoming.marker = (post_kind_i == KindMarker);
      incoming.complete = (post_symbols_i == '0);
      incoming.slot = post_slot_i;
      incoming.header = post_header_i;
      incoming.status = post_status_i;
      incoming.start = write_pointer_d;
      if (post_hit && ((post_kind_i == KindBurst) || (post_kind_i == KindMarker))) begin
        if (!queue_d[0].valid) begin
          queue_d[0] = incoming;
          progress_d = '0;
          progress_d.symbol_pointer = write_pointer_d;
        end else begin
          queue_d[1] = incoming;
        end
        writing_d   = (post_kind_i == KindBurst) && (post_symbols_i != '0);
        unwritten_d = post_symbols_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        queue_q[0] <= '0;
        queue_q[1] <= '0;
        progress_q <= '0;
        write_pointer_q <= '0;
        writing_q <= 1'b0;
        unwritten_q <= '0;
        busy_q <= 1'b0;
        header_queued_q <= 1'b0;
        header_reading_q <= 1'b0;
        header_tracing_q <= 1'b0;
        header_start_q <= '0;
        header_ready_q <= 1'b0;
      end else begin
        queue_q <= queue_d;
        progress_q <= progress_d;
        write_pointer_q <= write_pointer_d;
        writing_q <= writing_d;
        unwritten_q <= unwritten_d;
        busy_q <= busy_d;
        header_queued_q <= header_queued_d;
        header_reading_q <= header_reading_d;
        header_tracing_q <= header_tracing_d;
        header_start_q <= header_start_d;
        header_ready_q <= header_ready_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (done_hit && done_header_i) begin
        header_bits_q <= done_bits_i;
      end
    end

    // Oldest soft symbol still to be read, in ring order
    always_comb begin
      if (queue_q[0].valid && !queue_q[0].marker && !queue_q[0].aborted && !progress_q.drained) begin
        oldest = progress_q.symbol_pointer;
      end else if (queue_q[1].valid && !queue_q[1].marker && !queue_q[1].aborted) begin
        oldest = queue_q[1].start;
      end else if (header_queued_q || header_reading_q) begin
        oldest = header_start_q;
      end else begin
        oldest = write_pointer_q;
      end
    end

    assign used = write_pointer_q - oldest;
    assign room_o[channel] = !used[PointerWidth-1];
    assign available = write_pointer_q - progress_q.symbol_pointer;

    assign payload_request[channel] = queue_q[0].valid && !queue_q[0].marker &&
        !queue_q[0].aborted && !busy_q && !progress_q.drained &&
        (progress_q.started || slot_free_i[channel]) &&
        (queue_q[0].complete ||
         (available >= PointerWidth'(job_symbols(
        queue_q[0].header.rate
    ))));
    assign header_request[channel] = header_queued_q;
    assign close_request_o[channel] = queue_q[0].valid &&
        (queue_q[0].marker || (queue_q[0].aborted && !busy_q));

    assign head[channel] = queue_q[0];
    assign progress[channel] = progress_q;
    assign header_start[channel] = header_start_q;
    assign header_ready_o[channel] = header_ready_q;
    assign header_bits_o[channel] = header_bits_q;
    assign busy_o[channel] = busy_q;
    assign header_busy_o[channel] = header_queued_q || header_reading_q || header_tracing_q ||
        header_ready_q;
  end

  // Output lookup of the head burst
  assign lookup_slot_o = head[lookup_channel_i].slot;
  assign lookup_header_o = head[lookup_channel_i].header;
  assign lookup_status_o = head[lookup_channel_i].marker ? head[lookup_channel_i].status :
      StatusTruncated;
  assign lookup_first_o = head[lookup_channel_i].marker ||
      (progress[lookup_channel_i].steps_done < StepCountWidth'(SurvivorSteps));

  // Job choice
  assign region_free = !(&region_busy);
  assign pick_allowed = !grant_valid_q && !fetch_valid_q && !job_valid_q;

  sw_vit_arbiter #(
      .Width(NumChannels)
  ) u_header_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (header_request & {NumChannels{region_free}}),
      .advance_i    (pick_header),
      .grant_valid_o(header_grant_valid),
      .grant_index_o(header_grant)
  );

  sw_vit_arbiter #(
      .Width(NumChannels)
  ) u_payload_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (payload_request),
      .advance_i    (pick_payload),
      .grant_valid_o(payload_grant_valid),
      .grant_index_o(payload_grant)
  );

  assign pick_header  = pick_allowed && header_grant_valid;
  assign pick_payload = pick_allowed && !header_grant_valid && payload_grant_valid;
  assign pick_channel = pick_header ? header_grant : payload_grant;
  assign pick_region  = region_busy[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      region_busy <= '0;
    end else begin
      for (int unsigned region = 0; region < 2; region++) begin
        if (pick_header && (pick_region == region[0])) begin
          region_busy[region] <= 1'b1;
        end else if (done_valid_i && done_header_i && (done_region_i == region[0])) begin
          region_busy[region] <= 1'b0;
        end
      end
    end
  end

  // Grant stage, so that the context fetch starts from a register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      fetch_valid_q <= 1'b0;
    end else begin
      grant_valid_q <= pick_header || pick_payload;
      fetch_valid_q <= grant_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_header || pick_payload) begin
      grant_header_q  <= pick_header;
      grant_region_q  <= pick_region;
      grant_started_q <= progress[pick_channel].started;
      grant_channel_q <= pick_channel;
    end
  end

  // Fetch stage with the channel context and the partial products of the burst length
  always_ff @(posedge clk_i) begin
    logic [7:0] codeword_bytes;
    logic [3:0] depth;
    if (grant_valid_q) begin
      codeword_bytes = head[grant_channel_q].header.kprime +
          ((head[grant_channel_q].header.rs_code == RsT8) ? 8'd16 : 8'd32);
      depth = 4'(head[grant_channel_q].header.depth_m1) + 4'd1;
      fetch_q.channel <= grant_channel_q;
      fetch_q.is_header <= grant_header_q;
      fetch_q.region <= grant_region_q;
      fetch_q.header_start <= header_start[grant_channel_q];
      fetch_q.rate <= head[grant_channel_q].header.rate;
      fetch_q.progress <= progress[grant_channel_q];
      fetch_q.progress.started <= grant_started_q;
      for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
        fetch_partial_q[bit_index] <= depth[bit_index] ?
            (ProductWidth'(codeword_bytes) << bit_index) : '0;
      end
    end
  end

  // Shape stage with the job record and, once per burst, the burst length
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      total_write <= 1'b0;
    end else begin
      if (fetch_valid_q) begin
        job_valid_q <= 1'b1;
      end else if (job_ready_i) begin
        job_valid_q <= 1'b0;
      end
      total_write <= fetch_valid_q && !fetch_q.is_header && !fetch_q.progress.started;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [ProductWidth-1:0] payload_bytes;
    logic [StepCountWidth-1:0] steps_left;
    logic [StepCountWidth-1:0] done;
    logic [StepCountWidth-1:0] done_next;
    logic final_job;
    if (fetch_valid_q) begin
      payload_bytes = fetch_partial_q[0] + fetch_partial_q[1] + fetch_partial_q[2] +
          fetch_partial_q[3];
      total_channel <= fetch_q.channel;
      total_value   <= StepCountWidth'({payload_bytes, 3'b000}) + StepCountWidth'(TailBits);

      done = fetch_q.progress.steps_done;
      done_next = done + StepCountWidth'(JobSteps);
      steps_left = fetch_q.progress.steps_total - done;
      final_job = fetch_q.progress.started && (steps_left <= StepCountWidth'(JobSteps));

      job_q <= '0;
      job_q.channel <= ChannelWidth'(fetch_q.channel);
      job_q.is_header <= fetch_q.is_header;
      job_q.region <= fetch_q.region;
      if (fetch_q.is_header) begin
        job_q.rate <= Rate1_2;
        job_q.symbol_pointer <= fetch_q.header_start;
        job_q.steps <= JobStepWidth'(HeaderSteps);
        job_q.traceback <= 1'b1;
        job_q.traceback_length <= 8'(HeaderSteps);
        job_q.traceback_skip <= 7'(TailBits);
      end else begin
        // The first job of a burst is always a full one because the shortest payload has 142 steps
        job_q.rate <= fetch_q.rate;
        job_q.symbol_pointer <= fetch_q.progress.symbol_pointer;
        job_q.half <= fetch_q.progress.half;
        job_q.phase <= fetch_q.progress.phase;
        job_q.steps <= final_job ? JobStepWidth'(steps_left) : JobStepWidth'(JobSteps);
        job_q.step_base <= SurvivorAddrWidth'(done);
        job_q.restore <= fetch_q.progress.started;
        job_q.save <= !final_job;
        job_q.final_job <= final_job;
        job_q.from_best <= !final_job;
        if (final_job) begin
          job_q.traceback <= 1'b1;
          job_q.traceback_length <= 8'(steps_left) +
              ((done >= StepCountWidth'(TracebackDepth)) ? 8'(TracebackDepth) : 8'(done));
          job_q.traceback_skip <= 7'(TailBits);
          job_q.first_release <= (done < StepCountWidth'(SurvivorSteps));
        end else begin
          job_q.traceback <= fetch_q.progress.started &&
              (done_next >= StepCountWidth'(SurvivorSteps));
          job_q.traceback_length <= 8'(SurvivorSteps);
          job_q.traceback_skip <= 7'(TracebackDepth);
          job_q.first_release <= (done_next == StepCountWidth'(SurvivorSteps));
        end
      end
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o = job_q;

endmodule
