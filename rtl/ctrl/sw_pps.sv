// PPS synchronizer, edge detector and per-channel latches, together with the 48-bit count reads.
// On a rising edge every channel's sample count is copied in the same cycle. A read of any _LO
// register keeps bits 47:32 of the same value in one shadow register, which every _HI returns.

module sw_pps #(
    parameter int unsigned NumChannels = 32,
    localparam int unsigned ChannelIndexWidth = (NumChannels > 1) ? $clog2(NumChannels) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pps_i,

    input logic [sw_pkg::CountWidth-1:0] sample_count_i[NumChannels],

    // Register bus
    input  logic                                  read_i,
    input  logic                                  read_global_i,
    input  logic [         ChannelIndexWidth-1:0] read_channel_i,
    input  logic [sw_ctrl_pkg::RegIndexWidth-1:0] read_index_i,
    output logic [    sw_ctrl_pkg::DataWidth-1:0] read_data_o,

    output logic edge_o
);

  import sw_pkg::*;
  import sw_ctrl_pkg::*;

  localparam int unsigned HighWidth = CountWidth - DataWidth;

  // Synchronizer and rising edge
  logic pps_sync;
  logic pps_last;

  sw_sync #(
      .Stages(2)
  ) u_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(pps_i),
      .sync_o (pps_sync)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pps_last <= 1'b0;
    end else begin
      pps_last <= pps_sync;
    end
  end

  // With E the first edge that samples pps_i high, edge_o is high in the cycle after E + 1. The
  // sample counts in that cycle include the samples accepted at E + 1, as the latch must.
  assign edge_o = pps_sync && !pps_last;

  // Latches and edge count
  logic [CountWidth-1:0] latch[NumChannels];
  logic [DataWidth-1:0] pps_count;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_latch
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        latch[ch] <= '0;
      end else if (edge_o) begin
        latch[ch] <= sample_count_i[ch];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pps_count <= '0;
    end else if (edge_o) begin
      pps_count <= pps_count + 1'b1;
    end
  end

  // Reads through the shadow register
  logic [ HighWidth-1:0] shadow;
  logic [CountWidth-1:0] count_value;
  logic [CountWidth-1:0] latch_value;

  assign count_value = sample_count_i[read_channel_i];
  assign latch_value = latch[read_channel_i];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow <= '0;
    end else if (read_i && !read_global_i) begin
      if (read_index_i == ChSampleCountLo) begin
        shadow <= count_value[CountWidth-1:DataWidth];
      end else if (read_index_i == ChPpsLatchLo) begin
        shadow <= latch_value[CountWidth-1:DataWidth];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_data_o <= '0;
    if (read_i && read_global_i) begin
      if (read_index_i == RegPpsCount) begin
        read_data_o <= pps_count;
      end
    end else if (read_i) begin
      case (read_index_i)
        ChSampleCountLo:               read_data_o <= count_value[DataWidth-1:0];
        ChPpsLatchLo:                  read_data_o <= latch_value[DataWidth-1:0];
        ChSampleCountHi, ChPpsLatchHi: read_data_o <= DataWidth'(shadow);
        default:                       read_data_o <= '0;
      endcase
    end
  end

endmodule
