// Per-channel event and report counters and the stray sample count. Events of every source are
// registered first and then counted in the next cycle, so all of them may land on one cycle.
// Window discards are counted from the window retirement, and the acquisition unit's
// EventWindowDiscard is ignored here to avoid counting the same discard twice.

module sw_counters #(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Events, at most one per source and cycle
    input logic                                   ingest_valid_i,
    input logic           [ChannelIndexWidth-1:0] ingest_channel_i,
    input sw_pkg::event_e                         ingest_kind_i,
    input logic                                   acq_valid_i,
    input logic           [ChannelIndexWidth-1:0] acq_channel_i,
    input sw_pkg::event_e                         acq_kind_i,
    input logic                                   fsync_valid_i,
    input logic           [ChannelIndexWidth-1:0] fsync_channel_i,
    input sw_pkg::event_e                         fsync_kind_i,
    input logic                                   discard_valid_i,
    input logic           [ChannelIndexWidth-1:0] discard_channel_i,
    input logic                                   stray_i,

    // Report that has left
    input logic                                    report_valid_i,
    input logic            [ChannelIndexWidth-1:0] report_channel_i,
    input sw_pkg::status_e                         report_status_i,

    // Register bus
    input  logic                                  read_i,
    input  logic                                  read_global_i,
    input  logic [         ChannelIndexWidth-1:0] read_channel_i,
    input  logic [sw_ctrl_pkg::RegIndexWidth-1:0] read_index_i,
    output logic [    sw_ctrl_pkg::DataWidth-1:0] read_data_o,

    output logic drop_o
);

  import sw_pkg::*;
  import sw_ctrl_pkg::*;

  localparam int unsigned NumSources = 3;
  localparam int unsigned CounterIndexWidth = $clog2(NumCounters);

  // Event registers
  logic [NumSources-1:0] event_valid;
  logic [ChannelIndexWidth-1:0] event_channel[NumSources];
  event_e event_kind[NumSources];
  logic discard_valid;
  logic [ChannelIndexWidth-1:0] discard_channel;
  logic stray;
  logic report_valid;
  logic [ChannelIndexWidth-1:0] report_channel;
  status_e report_status;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      event_valid   <= '0;
      discard_valid <= 1'b0;
      stray         <= 1'b0;
      report_valid  <= 1'b0;
    end else begin
      event_valid   <= {fsync_valid_i, acq_valid_i, ingest_valid_i};
      discard_valid <= discard_valid_i;
      stray         <= stray_i;
      report_valid  <= report_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    event_channel[0] <= ingest_channel_i;
    event_kind[0]    <= ingest_kind_i;
    event_channel[1] <= acq_channel_i;
    event_kind[1]    <= acq_kind_i;
    event_channel[2] <= fsync_channel_i;
    event_kind[2]    <= fsync_kind_i;
    discard_channel  <= discard_channel_i;
    report_channel   <= report_channel_i;
    report_status    <= report_status_i;
  end

  always_comb begin
    drop_o = 1'b0;
    for (int source = 0; source < NumSources; source++) begin
      drop_o |= event_valid[source] && (event_kind[source] == EventDropped);
    end
  end

  // Channel counters, kept as flops in the generate blocks. The packed copy for the read mux keeps
  // synthesis from inferring a RAM, which would exceed the flow's limit in the large build.
  logic [NumChannels-1:0][NumCounters-1:0][CounterWidth-1:0] counter;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    for (genvar index = 0; index < NumCounters; index++) begin : g_counter
      logic [1:0] hits;

      always_comb begin
        hits = '0;
        if (index < NumStatusCounters) begin
          hits = 2'(report_valid && (report_channel == ChannelIndexWidth'(ch)) &&
                    (report_status == status_e'(index)));
        end else if (index == NumStatusCounters + int'(EventWindowDiscard)) begin
          hits = 2'(discard_valid && (discard_channel == ChannelIndexWidth'(ch)));
        end else begin
          for (int source = 0; source < NumSources; source++) begin
            hits += 2'(event_valid[source] && (event_channel[source] == ChannelIndexWidth'(ch)) &&
                       (event_kind[source] == event_e'(index - NumStatusCounters)));
          end
        end
      end

      logic [CounterWidth-1:0] value;

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          value <= '0;
        end else if (hits != '0) begin
          value <= value + CounterWidth'(hits);
        end
      end

      assign counter[ch][index] = value;
    end
  end

  logic [DataWidth-1:0] stray_count;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stray_count <= '0;
    end else if (stray) begin
      stray_count <= stray_count + 1'b1;
    end
  end

  // Register reads
  logic [RegIndexWidth-1:0] counter_reg;

  assign counter_reg = read_index_i - RegIndexWidth'(FirstCounterReg);

  always_ff @(posedge clk_i) begin
    read_data_o <= '0;
    if (read_i && read_global_i) begin
      if (read_index_i == RegStrayCount) begin
        read_data_o <= stray_count;
      end
    end else if (read_i && (read_index_i >= RegIndexWidth'(FirstCounterReg)) &&
                 (counter_reg < RegIndexWidth'(NumCounters))) begin
      read_data_o <= counter[read_channel_i][counter_reg[CounterIndexWidth-1:0]];
    end
  end

endmodule
