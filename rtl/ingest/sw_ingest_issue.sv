// Issue of one symbol of one tracked channel into the demodulator. A pick stage chooses a channel
// round robin, a fetch stage reads its 8 ring samples through the shared ring port, and a collect
// stage reads the context store and presents the whole record for one cycle. The stages overlap,
// so an issue leaves every 8 cycles while the ring port is free.

module sw_ingest_issue
  import sw_pkg::*;
  import sw_ctx_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels),
    localparam int unsigned RingAddressWidth = ChannelIndexWidth + RingAddrWidth,
    localparam int unsigned SampleIndexWidth = $clog2(IssueSamples)
) (
    input logic clk_i,
    input logic rst_ni,

    // Channel table
    input logic        [NumChannels-1:0] candidate_i,
    input logic        [NumChannels-1:0] flush_i,
    input logic        [NumChannels-1:0] in_flight_i,
    input logic        [ CountWidth-1:0] cursor_i   [NumChannels],
    input step_t                         step_i     [NumChannels],
    input logic        [NumChannels-1:0] first_i,
    input acq_result_t                   init_i     [NumChannels],

    output logic                         pick_o,
    output logic [ChannelIndexWidth-1:0] pick_channel_o,

    // Ring port
    output logic                           read_request_o,
    output logic    [RingAddressWidth-1:0] read_address_o,
    output logic    [SampleIndexWidth-1:0] read_index_o,
    input  logic                           read_grant_i,
    input  logic                           return_valid_i,
    input  logic    [SampleIndexWidth-1:0] return_index_i,
    input  sample_t                        return_data_i,

    // Context store write at retirement
    input logic                         ctx_write_i,
    input logic [ChannelIndexWidth-1:0] ctx_write_channel_i,
    input ctx_t                         ctx_write_data_i,

    sw_issue_if.source issue
);

  localparam int unsigned HighWidth = CountWidth - RingAddrWidth;
  localparam logic [SampleIndexWidth-1:0] LastSample = SampleIndexWidth'(IssueSamples - 1);

  // Pick
  logic [NumChannels-1:0] candidate_q;
  logic [NumChannels-1:0] flush_candidate_q;
  logic grant_valid;
  logic [ChannelIndexWidth-1:0] grant_channel;

  logic pick_valid_q;
  logic pick_flush_q;
  logic [ChannelIndexWidth-1:0] pick_channel_q;
  logic pick_load;
  logic pick_move;

  // Fetch
  logic fetch_valid_q;
  logic fetch_flush_q;
  logic [ChannelIndexWidth-1:0] fetch_channel_q;
  logic [RingAddrWidth-1:0] fetch_address_q;
  logic [SampleIndexWidth-1:0] fetch_reads_q;
  logic [RingAddrWidth-1:0] base_low_q;
  logic base_carry_q;
  logic [HighWidth-1:0] base_high_q;
  logic fetch_move;
  logic [CountWidth-1:0] pick_cursor;
  logic [RingAddrWidth:0] pick_base_low;

  // Collect
  logic collect_valid_q;
  logic collect_phase_q;
  logic collect_flush_q;
  logic [ChannelIndexWidth-1:0] collect_channel_q;
  logic [CountWidth-1:0] collect_base_count_q;
  logic collect_fire;
  logic collect_free;
  logic last_read_ready;
  logic [SampleIndexWidth-1:0] spacing_q;
  sample_t collected_q[IssueSamples-1];
  ctx_t ctx_read_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      candidate_q       <= '0;
      flush_candidate_q <= '0;
    end else begin
      candidate_q       <= candidate_i;
      flush_candidate_q <= flush_i;
    end
  end

  // A channel picked last cycle is still marked in the registered candidates, so the live
  // in-flight flags mask it.
  sw_ingest_arbiter #(
      .Width(NumChannels)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(candidate_q & ~in_flight_i),
      .advance_i(pick_load),
      .valid_o  (grant_valid),
      .index_o  (grant_channel)
  );

  assign pick_move = pick_valid_q && (!fetch_valid_q || fetch_move);
  assign pick_load = grant_valid && (!pick_valid_q || pick_move);
  assign pick_o = pick_load;
  assign pick_channel_o = grant_channel;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pick_valid_q   <= 1'b0;
      pick_flush_q   <= 1'b0;
      pick_channel_q <= '0;
    end else if (pick_load) begin
      pick_valid_q   <= 1'b1;
      pick_flush_q   <= flush_candidate_q[grant_channel];
      pick_channel_q <= grant_channel;
    end else if (pick_move) begin
      pick_valid_q <= 1'b0;
    end
  end

  // Fetch addresses
  assign pick_cursor = cursor_i[pick_channel_q];
  assign pick_base_low = {1'b0, pick_cursor[RingAddrWidth-1:0]} +
      (RingAddrWidth + 1)'(step_i[pick_channel_q].fetch_offset);

  // Flush visits read no samples and would otherwise follow each other every other cycle, but
  // the demodulator takes at most one issue per 8 cycles.
  assign collect_fire = collect_valid_q && collect_phase_q && spacing_q == '0;
  assign collect_free = !collect_valid_q || collect_fire;

  // The last sample is taken straight off the RAM output two cycles after its grant, so that
  // grant waits until collect is empty and the spacing lets the record leave on time.
  assign last_read_ready = !collect_valid_q && spacing_q <= SampleIndexWidth'(2);
  assign read_request_o = fetch_valid_q && !fetch_flush_q &&
      (fetch_reads_q != LastSample || last_read_ready);
  assign read_address_o = {fetch_channel_q, fetch_address_q};
  assign read_index_o = fetch_reads_q;
  assign fetch_move = fetch_valid_q && collect_free &&
      (fetch_flush_q || (fetch_reads_q == LastSample && read_grant_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_valid_q   <= 1'b0;
      fetch_flush_q   <= 1'b0;
      fetch_channel_q <= '0;
      fetch_reads_q   <= '0;
    end else if (pick_move) begin
      fetch_valid_q   <= 1'b1;
      fetch_flush_q   <= pick_flush_q;
      fetch_channel_q <= pick_channel_q;
      fetch_reads_q   <= '0;
    end else begin
      if (fetch_move) begin
        fetch_valid_q <= 1'b0;
      end
      if (read_grant_i) begin
        fetch_reads_q <= fetch_reads_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_move) begin
      fetch_address_q <= pick_base_low[RingAddrWidth-1:0];
      base_low_q      <= pick_base_low[RingAddrWidth-1:0];
      base_carry_q    <= pick_base_low[RingAddrWidth];
      base_high_q     <= pick_cursor[CountWidth-1:RingAddrWidth];
    end else if (read_grant_i) begin
      fetch_address_q <= fetch_address_q + 1'b1;
    end
  end

  // Collect, one cycle for the context read and one for the last sample
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      collect_valid_q   <= 1'b0;
      collect_phase_q   <= 1'b0;
      collect_flush_q   <= 1'b0;
      collect_channel_q <= '0;
    end else if (fetch_move) begin
      collect_valid_q   <= 1'b1;
      collect_phase_q   <= 1'b0;
      collect_flush_q   <= fetch_flush_q;
      collect_channel_q <= fetch_channel_q;
    end else if (collect_fire) begin
      collect_valid_q <= 1'b0;
    end else if (collect_valid_q) begin
      collect_phase_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      spacing_q <= '0;
    end else if (collect_fire) begin
      spacing_q <= LastSample;
    end else if (spacing_q != '0) begin
      spacing_q <= spacing_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_move) begin
      collect_base_count_q <= {base_high_q + HighWidth'(base_carry_q), base_low_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (return_valid_i && return_index_i != LastSample) begin
      collected_q[return_index_i] <= return_data_i;
    end
  end

  // Context store
  sw_ram_1r1w #(
      .Depth(NumChannels),
      .Width(CtxWidth)
  ) u_context (
      .clk_i          (clk_i),
      .read_i         (collect_valid_q && !collect_phase_q),
      .read_address_i (collect_channel_q),
      .rdata_o        (ctx_read_data),
      .write_i        (ctx_write_i),
      .write_address_i(ctx_write_channel_i),
      .wdata_i        (ctx_write_data_i)
  );

  // Issue record
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue.valid <= 1'b0;
    end else begin
      issue.valid <= collect_fire;
    end
  end

  // The context of a first issue is zeroed because the store has never been written for the
  // burst and may hold unknown bits.
  always_ff @(posedge clk_i) begin
    if (collect_fire) begin
      issue.channel    <= collect_channel_q;
      issue.first      <= first_i[collect_channel_q];
      issue.flush      <= collect_flush_q;
      issue.base_count <= collect_base_count_q;
      issue.init       <= init_i[collect_channel_q];
      issue.ctx        <= first_i[collect_channel_q] ? '0 : ctx_read_data;
      for (int index = 0; index < IssueSamples - 1; index++) begin
        issue.samples[index] <= collected_q[index];
      end
      issue.samples[IssueSamples-1] <= return_data_i;
    end
  end

endmodule
